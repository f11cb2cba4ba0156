# ============================================================================
# m66_tap_corr_issue_count.sby : rotation count stepped outside its run
# ============================================================================

# The mutant's count goes on through the end of a run and outside one, where
# no phasor is issued, so the copies differ in registers that only reach an
# output in a run that outlasts the last phasor by 64 clocks. eqy matches
# them register by register, so the pair is proved here by k-induction from
# reset on the age invariants of rbd_equiv_tap_corr_pair.sv, with the taps
# state as a model. The contract task proves that the estimator's taps state
# keeps to that model, so the two together cover the estimator.

[tasks]
outputs pair
state pair
control pair
issue pair
rotated pair
phasor pair
gain pair
terms pair
stage0 pair
stage1 pair
stage2 pair
stage3 pair
stage4 pair
stage5 pair
stage6 pair
stage7 pair
stage8 pair
stage9 pair
contract

[options]
mode prove
pair: depth 1
contract: depth 2

[engines]
pair: smtbmc boolector
contract: smtbmc yices

[script]
pair: read_slang rtl/common/rbd_pkg.sv rtl/detect/rbd_detect_pkg.sv rtl/common/rbd_cordic_rotate.sv rtl/detect/rbd_est_tap_corr.sv --top rbd_est_tap_corr -DSYNTHESIS
pair: prep -flatten -top rbd_est_tap_corr
pair: memory_map
pair: opt_clean
pair: expose w:rot_issued w:rot_angle w:rot_in_angle w:rot_primed w:rot_received w:t1_last w:t2_last w:t1_valid w:t2_valid w:t1_re w:t1_sum w:t1_difference w:rot_out_x w:rot_out_y w:t1_sample* w:t2_re* w:t2_im* w:even_* w:odd_* w:u_rotate.valid_pipe w:u_rotate.product_valid w:u_rotate.x_pipe w:u_rotate.y_pipe w:u_rotate.z_pipe w:u_rotate.x_high w:u_rotate.y_high w:u_rotate.x_low w:u_rotate.y_low
pair: rename rbd_est_tap_corr rbd_equiv_tap_corr_gold
pair: design -stash gold
pair: read_slang rtl/common/rbd_pkg.sv rtl/detect/rbd_detect_pkg.sv rtl/common/rbd_cordic_rotate.sv gate/rtl/detect/rbd_est_tap_corr.sv --top rbd_est_tap_corr -DSYNTHESIS
pair: prep -flatten -top rbd_est_tap_corr
pair: memory_map
pair: opt_clean
pair: expose w:rot_issued w:rot_angle w:rot_in_angle w:rot_primed w:rot_received w:t1_last w:t2_last w:t1_valid w:t2_valid w:t1_re w:t1_sum w:t1_difference w:rot_out_x w:rot_out_y w:t1_sample* w:t2_re* w:t2_im* w:even_* w:odd_* w:u_rotate.valid_pipe w:u_rotate.product_valid w:u_rotate.x_pipe w:u_rotate.y_pipe w:u_rotate.z_pipe w:u_rotate.x_high w:u_rotate.y_high w:u_rotate.x_low w:u_rotate.y_low
pair: rename rbd_est_tap_corr rbd_equiv_tap_corr_gate
pair: design -stash gate
pair: design -copy-from gold -as rbd_equiv_tap_corr_gold rbd_equiv_tap_corr_gold
pair: design -copy-from gate -as rbd_equiv_tap_corr_gate rbd_equiv_tap_corr_gate
outputs: read_verilog -formal -sv -DRBD_EQUIV_GOAL=0 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
state: read_verilog -formal -sv -DRBD_EQUIV_GOAL=1 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
control: read_verilog -formal -sv -DRBD_EQUIV_GOAL=2 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
issue: read_verilog -formal -sv -DRBD_EQUIV_GOAL=3 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
rotated: read_verilog -formal -sv -DRBD_EQUIV_GOAL=4 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
phasor: read_verilog -formal -sv -DRBD_EQUIV_GOAL=5 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
gain: read_verilog -formal -sv -DRBD_EQUIV_GOAL=6 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
terms: read_verilog -formal -sv -DRBD_EQUIV_GOAL=7 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
stage0: read_verilog -formal -sv -DRBD_EQUIV_GOAL=8 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
stage1: read_verilog -formal -sv -DRBD_EQUIV_GOAL=9 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
stage2: read_verilog -formal -sv -DRBD_EQUIV_GOAL=10 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
stage3: read_verilog -formal -sv -DRBD_EQUIV_GOAL=11 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
stage4: read_verilog -formal -sv -DRBD_EQUIV_GOAL=12 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
stage5: read_verilog -formal -sv -DRBD_EQUIV_GOAL=13 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
stage6: read_verilog -formal -sv -DRBD_EQUIV_GOAL=14 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
stage7: read_verilog -formal -sv -DRBD_EQUIV_GOAL=15 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
stage8: read_verilog -formal -sv -DRBD_EQUIV_GOAL=16 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
stage9: read_verilog -formal -sv -DRBD_EQUIV_GOAL=17 dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
pair: prep -top rbd_equiv_tap_corr_pair
contract: read_slang -f rtl/common.f -f rtl/detect.f dv/mutants/equiv/rbd_equiv_est_taps.sv --top rbd_equiv_est_taps -DSYNTHESIS
contract: prep -flatten -top rbd_equiv_est_taps
async2sync

[files]
rtl
gate
dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv dv/mutants/equiv/rbd_equiv_tap_corr_pair.sv
dv/mutants/equiv/rbd_equiv_est_taps.sv dv/mutants/equiv/rbd_equiv_est_taps.sv
