[tasks]
prove

[options]
prove: mode prove

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SHN_NO_SVA -D SHN_FORMAL_SMALL -I . shn_pkg.sv shn_pipe_decide.sv shn_inclusion_fv.sv --top shn_inclusion_fv
prep -top shn_inclusion_fv

[files]
../../rtl/shn_pkg.sv
../../rtl/shn_assert.svh
../../rtl/shn_pipe_decide.sv
./shn_inclusion_fv.sv
