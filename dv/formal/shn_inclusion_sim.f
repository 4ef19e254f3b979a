+incdir+../../rtl
../../rtl/shn_pkg.sv
../../rtl/shn_pipe_decide.sv
shn_inclusion_fv.sv
shn_inclusion_tb.sv
