# Yosys elaboration check of the whole design (make elab).
# Reads the file list with read_slang, elaborates the top, and fails on any latch,
# combinational loop, undriven net or multiply driven net. The RAM macros are black boxes (their
# behavioral models in the file list are not elaborated).
yosys -import
set top     $::env(IB_ELAB_TOP)
set flist   $::env(IB_ELAB_FILELIST)
set defines $::env(IB_ELAB_DEFINES)

set bb ""
foreach m $::env(IB_ELAB_BLACKBOXES) {
  append bb " --blackboxed-module $m"
}
yosys "read_slang -DSYNTHESIS $defines --top $top -f $flist $bb"
hierarchy -check -top $top
yosys proc
flatten
opt_clean
# Latches: none allowed in the product RTL (clock gating uses the ICG cell).
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
# Combinational loops, undriven and multiply driven nets.
check -assert
# Report the black boxes (RAM macros, ICG) that the design instantiates.
tee -o $::env(IB_ELAB_REPORT) stat -width
