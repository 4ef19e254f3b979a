[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . shn_pkg.sv shn_ram_sp.sv shn_set_array.sv shn_storage_fv.sv --top shn_storage_fv
prep -top shn_storage_fv
async2sync

[files]
../../rtl/shn_pkg.sv
../../rtl/shn_assert.svh
../../rtl/shn_ram_sp.sv
../../rtl/shn_set_array.sv
./shn_storage_fv.sv
