+define+SHN_FORMAL_SMALL
+incdir+../../rtl
-y ../../rtl
+libext+.sv
../../rtl/shn_pkg.sv
shn_retire_fv.sv
shn_retire_tb.sv
