+incdir+../../rtl
../../rtl/shn_pkg.sv
../../rtl/shn_ram_sp.sv
../../rtl/shn_set_bank.sv
../../rtl/shn_set_ctrl.sv
../../rtl/shn_set_rd_mux.sv
../../rtl/shn_set_array.sv
shn_storage_fv.sv
shn_storage_tb.sv
