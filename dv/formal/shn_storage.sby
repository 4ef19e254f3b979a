# Two write-buffer entries and one-bit rows, at eight sets in two banks. Four rows a bank is the
# fewest that can fill two entries with distinct rows and still miss them, so merge, free slot,
# drain order, forwarding and the refusal of a full bank all take part. The array only moves row
# data and compares row indices, so one bit is enough to tell the last write from any other.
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
read_slang -D FORMAL -D SYNTHESIS -I . shn_pkg.sv shn_ram_sp.sv shn_set_bank.sv shn_set_ctrl.sv shn_set_rd_mux.sv shn_set_array.sv shn_storage_fv.sv --top shn_storage_fv -G ROW_W=1 -G WB_DEPTH=2
prep -top shn_storage_fv
async2sync

[files]
../../rtl/shn_pkg.sv
../../rtl/shn_assert.svh
../../rtl/shn_ram_sp.sv
../../rtl/shn_set_bank.sv
../../rtl/shn_set_ctrl.sv
../../rtl/shn_set_rd_mux.sv
../../rtl/shn_set_array.sv
./shn_storage_fv.sv
