# ============================================================================
# m37_job_queue_budget_width.eqy : wider cast of the carrier share
# ============================================================================

# The wider sum is cut back to the width of available on assignment, and the
# share and the pool together stay below that width, so the budget cap
# register is the same on both sides. The widths on that line do not depend
# on the configuration, so the queue is compared at four contexts and four
# slots, which keeps the partition count small.

[gold]
read_slang rtl/common/rbd_pkg.sv rtl/common/rbd_fifo.sv rtl/decode/rbd_job_queue.sv formal/equiv/rbd_equiv_job_queue_small.sv --top rbd_equiv_job_queue_small -DSYNTHESIS
prep -top rbd_equiv_job_queue_small

[gate]
read_slang rtl/common/rbd_pkg.sv rtl/common/rbd_fifo.sv gate/rtl/decode/rbd_job_queue.sv formal/equiv/rbd_equiv_job_queue_small.sv --top rbd_equiv_job_queue_small -DSYNTHESIS
prep -top rbd_equiv_job_queue_small

[strategy sat]
use sat
depth 1
