+incdir+../../rtl
../../rtl/shn_pkg.sv
../../rtl/shn_mem_req_tx.sv
shn_credit_mem_fv.sv
shn_credit_mem_tb.sv
