[tasks]
prove

[options]
prove: mode prove
prove: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SHN_NO_SVA -I . shn_pkg.sv shn_mem_req_tx.sv shn_credit_mem_fv.sv --top shn_credit_mem_fv
prep -top shn_credit_mem_fv
async2sync

[files]
../../rtl/shn_pkg.sv
../../rtl/shn_assert.svh
../../rtl/shn_mem_req_tx.sv
./shn_credit_mem_fv.sv
