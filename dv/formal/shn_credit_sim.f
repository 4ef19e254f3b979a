+incdir+../../rtl
../../rtl/shn_pkg.sv
../../rtl/shn_fifo.sv
../../rtl/shn_link_tx.sv
../../rtl/shn_link_rx.sv
shn_credit_fv.sv
shn_credit_tb.sv
