// ============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// The package keeps widths and constants that only some builds use
lint_off -rule UNUSEDPARAM -file "*/rbd_pkg.sv"

// Assertions read the asynchronous reset in their disable iff clause
lint_off -rule SYNCASYNCNET

// Output units keep the common configuration parameter for the top level
lint_off -rule UNUSEDPARAM -file "*/output/rbd_*.sv" -match "*'CFG'*"
// The framer counts its beats itself and ignores the decoder's iteration field
lint_off -rule UNUSEDSIGNAL -file "*/rbd_crc_framer.sv" -match "*'dec'*"
// Decode units read only their own fields of the runtime settings
lint_off -rule UNUSEDSIGNAL -file "*/decode/rbd_*.sv" -match "*'ctrl'*"
// Control units read only their own fields of the runtime settings
lint_off -rule UNUSEDSIGNAL -file "*/control/rbd_*.sv" -match "*'ctrl'*"
// The plan walk needs only the uncorrectable flag; the scrubber logs corrected words
lint_off -rule UNUSEDSIGNAL -file "*/control/rbd_scheduler.sv" -match "*'word_single'*"
lint_off -rule UNUSEDSIGNAL -file "*/control/rbd_scheduler.sv" -match "*'syndrome'*"
// Decoder stages pass whole structs along and read only some of their fields
lint_off -rule UNUSEDSIGNAL -file "*/ldpc/rbd_ldpc_*.sv" -match "*Bits of signal are not used*"
// Decoder submodules keep the common configuration parameter
lint_off -rule UNUSEDPARAM -file "*/ldpc/rbd_ldpc_*.sv" -match "*'CFG'*"
// The generated code table lists every size, including ones only the testbench reads
lint_off -rule UNUSEDPARAM -file "*/ldpc/rbd_ldpc_table.sv"
// The report keeps only the tag of an allocation
lint_off -rule UNUSEDSIGNAL -file "*/rbd_report.sv" -match "*'ctx_start'*"
// The decode package keeps chunk constants that not every decode unit uses
lint_off -rule UNUSEDPARAM -file "*/rbd_decode_pkg.sv"
// The detector package holds constants for both the detector and the estimator
lint_off -rule UNUSEDPARAM -file "*/detect/rbd_detect_pkg.sv"
// APB4 protection is accepted and ignored
lint_off -rule UNUSEDSIGNAL -file "*/rbd_apb_regs.sv" -match "*'pprot'*"

// The tracker package is compiled into every build and only the tracker uses its constants
lint_off -rule UNUSEDPARAM -file "*/rbd_phase_tracker_pkg.sv"

// The scheduler's slot index is an observation output with no consumer at the top
lint_off -rule UNUSEDSIGNAL -file "*/rbd_top.sv" -match "*slot_index*"

// The decoder package's sizes are seen by every unit top that the file list reads
lint_off -rule UNUSEDPARAM -file "*/rbd_ldpc_pkg.sv"

// The timing engine package is compiled into every build and only the engine uses its constants
lint_off -rule UNUSEDPARAM -file "*/rbd_timing_pkg.sv"
