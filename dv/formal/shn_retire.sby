# One task a class group, each by BMC from reset to depth 54, which is the first step at which
# a tracker allocated right after reset could be DEPTH + 1 = 51 cycles old. Allocation loads the
# tracker's whole state, so that tracker stands for every allocation, and BMC to this depth is
# complete for the bound. The cover task shows a tracker of every class retiring under the same
# assumptions.
# Not covered: a second replay of a tracker, a grant or answer later than two cycles after its
# first chance, and the wait behind older trackers of the line, which the hazard proof bounds.
[tasks]
reads
dataless
copy_backs
writes
cmos
stashes
atomics
atomic_store
back_inv_flush
cover

[options]
~cover: mode bmc
~cover: depth 54
cover: mode cover
cover: depth 40

[engines]
~cover: abc bmc3
cover: smtbmc bitwuzla

[script]
reads: read_slang -D FORMAL -D SHN_NO_SVA -D SHN_FORMAL_SMALL -I rtl -y rtl --libext .sv rtl/shn_pkg.sv shn_retire_fv.sv --top shn_retire_fv -G GROUP=1
dataless: read_slang -D FORMAL -D SHN_NO_SVA -D SHN_FORMAL_SMALL -I rtl -y rtl --libext .sv rtl/shn_pkg.sv shn_retire_fv.sv --top shn_retire_fv -G GROUP=2
copy_backs: read_slang -D FORMAL -D SHN_NO_SVA -D SHN_FORMAL_SMALL -I rtl -y rtl --libext .sv rtl/shn_pkg.sv shn_retire_fv.sv --top shn_retire_fv -G GROUP=3
writes: read_slang -D FORMAL -D SHN_NO_SVA -D SHN_FORMAL_SMALL -I rtl -y rtl --libext .sv rtl/shn_pkg.sv shn_retire_fv.sv --top shn_retire_fv -G GROUP=4
cmos: read_slang -D FORMAL -D SHN_NO_SVA -D SHN_FORMAL_SMALL -I rtl -y rtl --libext .sv rtl/shn_pkg.sv shn_retire_fv.sv --top shn_retire_fv -G GROUP=5
stashes: read_slang -D FORMAL -D SHN_NO_SVA -D SHN_FORMAL_SMALL -I rtl -y rtl --libext .sv rtl/shn_pkg.sv shn_retire_fv.sv --top shn_retire_fv -G GROUP=6
atomics: read_slang -D FORMAL -D SHN_NO_SVA -D SHN_FORMAL_SMALL -I rtl -y rtl --libext .sv rtl/shn_pkg.sv shn_retire_fv.sv --top shn_retire_fv -G GROUP=7
atomic_store: read_slang -D FORMAL -D SHN_NO_SVA -D SHN_FORMAL_SMALL -I rtl -y rtl --libext .sv rtl/shn_pkg.sv shn_retire_fv.sv --top shn_retire_fv -G GROUP=8
back_inv_flush: read_slang -D FORMAL -D SHN_NO_SVA -D SHN_FORMAL_SMALL -I rtl -y rtl --libext .sv rtl/shn_pkg.sv shn_retire_fv.sv --top shn_retire_fv -G GROUP=9
cover: read_slang -D FORMAL -D SHN_NO_SVA -D SHN_FORMAL_SMALL -I rtl -y rtl --libext .sv rtl/shn_pkg.sv shn_retire_fv.sv --top shn_retire_fv
prep -top shn_retire_fv
async2sync

# The tracker and the decision are found by module name in the RTL folder, so a split of the
# tracker into submodules needs no change here
[files]
rtl ../../rtl
./shn_retire_fv.sv
