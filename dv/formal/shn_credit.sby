[tasks]
prove

[options]
prove: mode prove
prove: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SHN_NO_SVA -I . shn_pkg.sv shn_fifo.sv shn_link_tx.sv shn_link_rx.sv shn_credit_fv.sv --top shn_credit_fv
prep -top shn_credit_fv
async2sync

[files]
../../rtl/shn_pkg.sv
../../rtl/shn_assert.svh
../../rtl/shn_fifo.sv
../../rtl/shn_link_tx.sv
../../rtl/shn_link_rx.sv
./shn_credit_fv.sv
