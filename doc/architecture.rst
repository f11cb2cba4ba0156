=========================
Roanne-BDM architecture
=========================

1. Design
=========

The receive chain is a set of pipelines shared by all carriers. One instance of each unit serves
every carrier, and the state of each burst in flight is held in a burst context, named by a
context number and a generation. Units exchange valid/ready streams that carry the context tag
with the data. Within one context, data stays in order. Across contexts, it interleaves freely.

The units, their modules and their jobs are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 28 52

   * - Unit
     - Module
     - Job
   * - Ingress
     - rbd_ingress
     - Sample input, per-carrier counts and slot bases, stall timers, idle noise floor, partial
       word flush
   * - Sample ring
     - rbd_sample_ring
     - Per-carrier circular sample store with SECDED, one writer and two readers
   * - Plan table
     - rbd_plan_table
     - Two plan banks with SECDED, entry counts, swap, APB window, scrubbing
   * - Scheduler
     - rbd_scheduler
     - Slot index, in-order plan walk, validation, code parameters, carrier queues, expiry
   * - Context manager
     - rbd_context_mgr
     - Context and region allocation, outcome commit, watchdog, stall, kill
   * - Preamble detector
     - rbd_preamble_detector
     - Window store, differential correlation over 33 hypotheses, threshold, exclusion
   * - Preamble estimator
     - rbd_preamble_est
     - Frequency cascade, data-aided timing and phase
   * - Timing
     - rbd_timing
     - Farrow interpolation, Gardner tracking, gain
   * - Symbol buffer
     - rbd_symbuf
     - Symbol regions with SECDED, ownership checks, scrubbing
   * - Phase tracker
     - rbd_phase_tracker
     - NCO, pilot phase smoothing and interpolation, slip repair
   * - Demapper
     - rbd_demapper
     - Amplitude and Es/N0 estimation, max-log LLRs
   * - Dematcher
     - rbd_dematcher
     - Bit deinterleaving and inverse rate matching into the LLR region
   * - LLR pool
     - rbd_llr_pool
     - LLR regions in four banks with SECDED, loader port, scrubbing
   * - Job queue
     - rbd_job_queue
     - Ready jobs, iteration caps, deadlines, lane group dispatch
   * - LDPC decoder
     - rbd_ldpc_decoder
     - Layered normalized min-sum over four lane groups
   * - CRC and framer
     - rbd_crc_framer
     - CRC16 check, output stream
   * - Report
     - rbd_report
     - Status FIFO, stream queue, statistics, noise reference
   * - Registers
     - rbd_apb_regs
     - APB4 slave, settings, interrupts, error log

Shared pieces sit in ``rtl/common``: the package ``rbd_pkg`` with the configuration struct and the
stream types, the RAM wrappers, SECDED, FIFO, arbiter, CORDIC, reciprocal and reset synchronizer.

2. Configuration
================

Every size is a field of the one configuration struct ``rbd_cfg_t``. The defaults, which are
those of the product, are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 36 16 48

   * - Field
     - Default
     - Meaning
   * - NUM_CARRIERS
     - 16
     - Carriers
   * - NUM_CONTEXTS
     - 64
     - Burst contexts
   * - SYMBUF_REGIONS, SYMBUF_SYMBOLS
     - 32, 256
     - Symbol buffer regions and their depth
   * - LLR_REGIONS, LLR_REGION
     - 32, 8192
     - LLR pool regions and their size in LLRs
   * - PLAN_ENTRIES
     - 512
     - Entries per plan bank
   * - RING_SYMBOLS
     - 256
     - Sample ring depth per carrier
   * - Z_MAX, LANE_GROUPS
     - 160, 4
     - Decoder lanes and lane groups
   * - LLR_W, Q_W, R_W
     - 6, 8, 6
     - Channel LLR, APP and check message widths
   * - STATUS_DEPTH
     - 64
     - Status FIFO entries

3. Scheduling and contexts
==========================

The scheduler walks the active plan bank in entry order, one entry per clock, and keeps up to
four validated entries per carrier. Each entry waits until its slot has begun and the carrier's
slot base is known, which fixes its nominal start. The context manager allocates a context when
the carrier's sample count passes the nominal start. At that point it broadcasts the entry's
descriptor to every unit that keeps per-context state, and it sends the window request to the
detector.

The plan table passes the stored codes of an entry to the scheduler with the bank it read. The
scheduler corrects the four words, flags each word it cannot correct and reads every field of a
flagged word as zero. It ends such an entry with reason plan ECC, which carries the flags and the
bank to the report unit without taking a context.

A queued entry expires late when its slot ends before it starts, or when its slot has begun and
the carrier has been silent for the stall timeout. An entry whose slot has not begun never expires
for a stall, so a gap on the input ends only the bursts that overlap it. The walk pauses while the
outcome path cannot accept, so a run of expiries never overflows the report path.

The ring stores each carrier's samples in words of four. When a carrier has delivered no sample
for 256 clocks, the ingress writes its partial word padded with zeros, and the carrier's sample
count then includes only the samples held. The word is written again in full when the carrier
resumes. The ingress also counts every accepted sample, and the context manager takes this input
count to decide that a burst end is reached. A burst end is then reached with its last sample and
not up to three sample spacings later (576 clocks at 0.25 Msym/s), and a carrier that stops in the
middle of a word after a burst reaches the burst end whatever the stall timeout.

Started contexts are covered by the same stall rule until their burst end is reached. After that,
the watchdog takes over. It is armed at most 20 clocks after the end is reached, since the context
manager compares one carrier's count per clock, and fires after the programmed bound of at most
19,500 clocks. A firing watchdog waits behind at most one expiry per other context, and a claim
that wins while another source waits holds the claims back for the next clock, so at most one claim
comes before each of those expiries. The outcome is therefore committed within 19,650 clocks, which
leaves 350 clocks for the report path within the 20,000-clock outcome limit.

A context whose burst end is never reached, because its carrier stops with STALL at 0, is ended
by the context bound instead. Each context keeps a deadline of 1,700 ticks of 1,024 clocks from its
allocation, which covers the longest burst at 0.25 Msym/s with its window and decode time, and the
stall scan compares one context's deadline per clock and commits late (watchdog) once it passes.

The context manager is the single commit point. Units claim outcomes, one claim is taken per
clock, the first claim for a context instance wins, and a unit's claim beats the watchdog in the
same clock. Every commit except one made for the CRC and framer unit is followed by a kill
broadcast with the context's generation, and every unit drops that context instance. The framer
claims only after every other unit has finished with a context, so its claim needs no kill. This
is what lets a started packet complete.

Symbol and LLR regions are allocated separately at first use and released after the last demapped
symbol and after the decoder load. Each region records its owner's tag, and each access carries
the tag, so an access by a stale owner is blocked and logged.

4. Demodulation
===============

The detector loads the window from 8 symbols before to 72 symbols after the nominal start into a
double-buffered window store, and evaluates 33 hypotheses at half-symbol spacing. The weights of
the differential correlation are multiples of 90 degrees, so the correlator needs adders only.
Adjacent hypotheses are combined so that a quarter-symbol offset keeps the peak. Hypotheses that
start more than half a symbol before the previous burst's detected end on the carrier are masked.

The preamble estimator removes the unique word and refines the frequency over lags of 4, 16 and
32 symbols, each lag resolving the ambiguity of the next. It then interpolates the coherent
correlation across the detected hypothesis and its neighbours for the timing, and takes the phase
at the preamble centre.

The timing engine interpolates two points per symbol with a cubic Farrow filter and tracks the
timing with a Gardner detector and a proportional-integral loop. It issues at most one symbol per
clock over all contexts and one every eight clocks per context. The phase tracker derotates the
symbols, measures a phase on every pilot block, smooths it over up to four blocks either side and
interpolates it across each segment. A departure from the predicted phase larger than the
modulation's slip threshold, confirmed by the next two blocks with a margin scaled to the measured
spread of the block phases, is taken as a cycle slip. No slip is taken where the spread is too
large for the margin to be met. Smoothing then stops at the step and each half of the segment takes the phase of its nearer block. The demapper estimates the amplitude and Es/N0 from the preamble and early
pilots and forms max-log LLRs scaled by the inverse noise power.

5. Decoding
===========

The dematcher deinterleaves each symbol's bits and places every LLR at its circular-buffer
position with counters and compare-and-wrap. Each bit stream fills an eight-LLR chunk register.
The first write of a burst to a chunk writes zeros where it has no LLR, without reading the old
contents, and later writes to the chunk read, merge and write back. After the last symbol the rest
of the last column is written with zeros, and the job is queued only after that write has been
committed.

The placement is exact and is stated here for the decoder's input. A burst has D data symbols of
Qm bits, E = Qm D, F = K - K' filler bits and P = Ncb - F non-filler positions. LLR i of data
symbol j (``llr[i]``, label bit b_i) is rate-matched bit k = i D + j. Its non-filler index is n = k
mod P, and its position in the LLR region is r = n when n < K' - 2Zc and r = n + F otherwise.
Region position r holds codeword bit r + 2Zc. Because the effective code rate is at least 1/5,
E never exceeds P, so every position receives at most one LLR and is stored as the demapper sent
it. A repetition, which the plan validation rules out, would be added to the stored value and
saturated to +-31.

The zero fill sets the F filler positions, K' - 2Zc to K' - 2Zc + F - 1, to zero. It also sets to
zero every position after the last one written (position r of k = E - 1, counted to the end of its
chunk) up to the end of the loader row of 32 that holds the end of the last column in use. The
last column ends at the smallest multiple of Zc that is at least 12Zc and above that position.
Every position that the loader reads therefore holds either this burst's LLR or zero, whatever the
region held before.

The phase tracker takes a context's LLR region before the context's first data symbol and holds
the context while no region is free, so every beat reaches the dematcher for a context that
already holds its region. The dematcher records the region from the grant broadcast and makes no
request of its own. Its chunks pass one queue in arrival order, and the tail fills follow in the
order in which the bursts end, so no context can hold up the writes of another.

The job queue keeps jobs in arrival order and skips killed jobs at its head. A kill that comes
before its job is held for the context until the context's next job or arm, so the late job of a
killed instance is marked on arrival and a later instance is never dropped by an old mark. The
iteration cap of a job is the least of the maximum, the carrier's share and the shared remainder of
the superframe budget, and what fits before the earliest queued deadline once every queued job's
minimum work is reserved. Jobs go to four 40-lane decoder groups, one group for Zc up to 40, a pair
up to 80 and all four above.

The decoder runs layered normalized min-sum over the active rows. Its APP memory is double-buffered
so that the next job loads at 32 LLRs per clock while the current one decodes. The loader holds a
pool request it has offered until the pool takes it, also when the job is killed or its load fails.
Filler bits load as saturated zeros and punctured or untransmitted positions as zero. Decoding stops
after a full iteration in which every check was satisfied and no hard decision changed. An APP of
exactly zero reads as bit 0, and a check with two or more zero APPs after its update counts as
unsatisfied. A block whose LLRs are all zero runs to its iteration cap and ends not converged.

A layer's write-back starts in the clock its minimum is registered, and a read of a column whose
write is still in flight takes the value from the write pipeline. Each q magnitude is scaled by the
normalization factor before the minimum search, so the write-back takes the two minima without a
multiplier. The scaled value is truncated, but a magnitude of 2 LSB or more keeps at least 1 LSB, so
that factors below 4/8 still pass a check's sign. The q values of a layer are held in one of two
banks, which the layer after next may start to refill four clocks before the last write. Each layer
reads first the columns that its two predecessors do not hold and writes first those that its
successor reads. An iteration takes at most 1.25 times the active circulants plus 10 clocks. A job
that is killed while its hard decisions are being sent stops before its next beat, and a beat
already offered is held until it is taken.

6. Memories
===========

Every RAM sits behind a wrapper and carries SECDED. A correctable error is corrected in flight,
counted and logged, and the scrubber writes the corrected word back in an idle cycle. The scrubber
abandons a write-back when a functional or APB write reached the word after its read. The plan
table and the sample ring hold their reads while their event queue could not take one more event,
so none of their events is lost before the error log. The LLR pool and the decoder hold one event
for each bank or lane group. An event that finds its register still full is dropped and counted
on the unit's mem_event_lost output, as is every further error that one lane group finds in the
same clock. The memories are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Memory
     - Organization
     - Scrubbed
   * - Plan table
     - 2 banks × 512 entries × 4 words × 39 bits
     - yes
   * - Sample ring
     - 16 × 128 words × 104 bits
     - no, rewritten continuously
   * - Symbol buffer
     - 32 regions × 256 symbols × 30 bits
     - yes
   * - LLR pool
     - 32 regions × 8,192 LLRs, 4 banks of 8-LLR chunks × 55 bits
     - yes
   * - Decoder APP and check messages
     - Per lane group, double-buffered APP
     - no
   * - Status FIFO
     - 64 × 128 bits
     - no

7. Verification
===============

The top-level tests share one testbench, ``tb_top`` in dv/top, which holds the environment with
rbd_top and every test as a module of its own, each in its test's folder. The plusarg
``+TEST=<name>`` chooses the test at run time, and the processes of every other test module stay
idle. rbd_top and the environment are therefore compiled once for ``make test`` and once, with
coverage on, for ``make coverage``, and a test costs only its run. Each run keeps the seed that is
derived from its test's name. Every unit test is built on its own from its folder in dv/unit.
