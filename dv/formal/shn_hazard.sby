[tasks]
prove
wait

[options]
mode prove

[engines]
abc pdr

[script]
prove: read_slang -D FORMAL -D SHN_NO_SVA -D SHN_FORMAL_SMALL -I . shn_pkg.sv shn_hazard_cam.sv shn_hazard_fv.sv --top shn_hazard_fv
wait: read_slang -D FORMAL -D SHN_NO_SVA -D SHN_FORMAL_SMALL -D SHN_FV_WAIT -I . shn_pkg.sv shn_hazard_cam.sv shn_hazard_fv.sv --top shn_hazard_fv
prep -top shn_hazard_fv
async2sync

[files]
../../rtl/shn_pkg.sv
../../rtl/shn_assert.svh
../../rtl/shn_hazard_cam.sv
./shn_hazard_fv.sv
