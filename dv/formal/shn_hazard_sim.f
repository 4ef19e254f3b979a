+define+SHN_FORMAL_SMALL
+define+SHN_FV_WAIT
+incdir+../../rtl
../../rtl/shn_pkg.sv
../../rtl/shn_hazard_cam.sv
shn_hazard_fv.sv
shn_hazard_tb.sv
