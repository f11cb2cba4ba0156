// ============================================================================
// rbd_pkg.sv : shared configuration, types and constants
// ============================================================================

package rbd_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned NUM_CARRIERS;
    int unsigned NUM_CONTEXTS;
    int unsigned SYMBUF_REGIONS;
    int unsigned SYMBUF_SYMBOLS;
    int unsigned LLR_REGIONS;
    int unsigned LLR_REGION;
    int unsigned PLAN_ENTRIES;
    int unsigned RING_SYMBOLS;
    int unsigned Z_MAX;
    int unsigned LANE_GROUPS;
    int unsigned LLR_W;
    int unsigned Q_W;
    int unsigned R_W;
    int unsigned STATUS_DEPTH;
  } rbd_cfg_t;

  localparam rbd_cfg_t RBD_CFG_DEFAULT = '{
      NUM_CARRIERS   : 16,
      NUM_CONTEXTS   : 64,
      SYMBUF_REGIONS : 32,
      SYMBUF_SYMBOLS : 256,
      LLR_REGIONS    : 32,
      LLR_REGION     : 8192,
      PLAN_ENTRIES   : 512,
      RING_SYMBOLS   : 256,
      Z_MAX          : 160,
      LANE_GROUPS    : 4,
      LLR_W          : 6,
      Q_W            : 8,
      R_W            : 6,
      STATUS_DEPTH   : 64
  };

  // ==========================================================================
  // Field widths
  // ==========================================================================

  // Widths of the shared structs follow the default configuration. A unit
  // built for another configuration takes its own structs as type parameters.
  localparam int CARRIER_W = $clog2(RBD_CFG_DEFAULT.NUM_CARRIERS);
  localparam int CTX_W = $clog2(RBD_CFG_DEFAULT.NUM_CONTEXTS);
  localparam int GEN_W = 4;
  localparam int SREGION_W = $clog2(RBD_CFG_DEFAULT.SYMBUF_REGIONS);
  localparam int LREGION_W = $clog2(RBD_CFG_DEFAULT.LLR_REGIONS);
  localparam int ENTRY_W = $clog2(RBD_CFG_DEFAULT.PLAN_ENTRIES);
  localparam int COUNT_W = ENTRY_W + 1;

  localparam int SAMPLE_W = 12;
  localparam int IQ_W = 2 * SAMPLE_W;
  localparam int SCOUNT_W = 32;
  localparam int SLOT_W = 32;
  localparam int SLOT_INDEX_W = 16;
  localparam int TIME_W = 32;

  localparam int SYMLEN_W = 13;
  localparam int DLEN_W = 12;
  localparam int OFFSET_W = 12;
  localparam int TERMINAL_W = 16;
  localparam int AMP_W = 16;
  localparam int PAYLOAD_BYTES_W = 8;
  localparam int RATE_W = 4;

  localparam int ZC_W = 8;
  localparam int ZC_INDEX_W = 5;
  localparam int KB_W = 4;
  localparam int KBITS_W = 11;
  localparam int NCB_W = 13;
  localparam int E_W = 14;
  localparam int ROWS_W = 6;
  localparam int ITER_W = 6;
  localparam int RATIO_W = 8;

  localparam int PHASE_W = 16;
  localparam int FREQ_W = 16;
  localparam int FRAC_W = 8;
  localparam int METRIC_W = 16;

  localparam int CH_LLR_W = 6;
  localparam int QM_MAX = 4;
  localparam int OUT_W = 64;

  // ==========================================================================
  // Burst format
  // ==========================================================================

  localparam int PREAMBLE_SYMBOLS = 64;
  localparam int SEGMENT_SYMBOLS = 32;
  localparam int PILOT_SYMBOLS = 2;
  localparam int MAX_BURST_SYMBOLS = 4096;
  localparam int MAX_DATA_SYMBOLS = 3794;
  localparam int WINDOW_EARLY_SYMBOLS = 8;
  localparam int WINDOW_LATE_SYMBOLS = 72;
  localparam int HYPOTHESES = 33;
  localparam int MIN_PAYLOAD_BITS = 256;
  localparam int MAX_PAYLOAD_BITS = 1536;
  localparam int CRC_BITS = 16;

  // Unique word as QPSK indices q, symbol exp(j*(pi/4 + q*pi/2)), first
  // symbol in bits [1:0]. Its differential sequence has an aperiodic
  // sidelobe peak of 4.12 against 63 over lags 1 to 8 symbols.
  localparam logic [127:0] UNIQUE_WORD =
      128'h2707_8790_D841_9FFB_11FE_9868_2C47_F16F;
  localparam logic [1:0] PILOT_INDEX = 2'd0;

  // Nominal symbol amplitude after the timing engine's gain (RMS, LSB)
  localparam int SYMBOL_RMS = 512;

  typedef enum logic [1:0] {
    MOD_QPSK   = 2'd0,
    MOD_8PSK   = 2'd1,
    MOD_16APSK = 2'd2
  } rbd_mod_e;

  // ==========================================================================
  // Outcomes and reasons
  // ==========================================================================

  typedef enum logic [2:0] {
    OUT_DECODED       = 3'd0,
    OUT_CRC_FAIL      = 3'd1,
    OUT_NOT_CONVERGED = 3'd2,
    OUT_NO_BURST      = 3'd3,
    OUT_LATE          = 3'd4,
    OUT_MEM_ERROR     = 3'd5
  } rbd_outcome_e;

  localparam int NUM_OUTCOMES = 6;

  typedef enum logic [4:0] {
    RSN_NONE          = 5'd0,
    RSN_ITER_MAX      = 5'd1,
    RSN_ITER_BUDGET   = 5'd2,
    RSN_ITER_DEADLINE = 5'd3,
    RSN_DETECT        = 5'd4,
    RSN_NO_CONTEXT    = 5'd5,
    RSN_RING_OVERRUN  = 5'd6,
    RSN_INPUT_STALL   = 5'd7,
    RSN_QUEUE_DEADLINE = 5'd8,
    RSN_WATCHDOG      = 5'd9,
    RSN_SLOT_MISSED   = 5'd10,
    RSN_SF_ENDED      = 5'd11,
    RSN_PLAN_ECC      = 5'd12,
    RSN_PLAN_RANGE    = 5'd13,
    RSN_PLAN_CARRIER  = 5'd14,
    RSN_PLAN_LENGTH   = 5'd15,
    RSN_PLAN_RATE     = 5'd16,
    RSN_PLAN_OVERLAP  = 5'd17,
    RSN_RING_ECC      = 5'd18,
    RSN_SYMBUF_ECC    = 5'd19,
    RSN_LLR_ECC       = 5'd20,
    RSN_DECODER_ECC   = 5'd21,
    RSN_STATE_ECC     = 5'd22
  } rbd_reason_e;

  // ==========================================================================
  // Plan entry
  // ==========================================================================

  // Word 0
  localparam int PE0_SLOT_LSB = 0;  // start slot index, 16 bits
  localparam int PE0_OFFSET_LSB = 16;  // start offset in symbols, 12 bits
  localparam int PE0_CARRIER_LSB = 28;  // carrier, 4 bits
  // Word 1
  localparam int PE1_DLEN_LSB = 0;  // data symbols D, 12 bits
  localparam int PE1_MOD_LSB = 12;  // modulation, 2 bits
  localparam int PE1_RATE_LSB = 14;  // code rate index, 4 bits
  localparam int PE1_BYTES_LSB = 18;  // payload bytes, 8 bits
  localparam int PE1_RSVD_LSB = 26;  // reserved, zero
  // Word 2
  localparam int PE2_TERMINAL_LSB = 0;  // terminal, 16 bits
  localparam int PE2_AMP_LSB = 16;  // expected RMS amplitude, UQ12.4 LSB
  // Word 3 is reserved and must be zero

  localparam int PLAN_WORD_W = 32;
  localparam int PLAN_CODE_W = 39;
  localparam int PLAN_WORDS = 4;

  typedef struct packed {
    logic [PLAN_WORDS-1:0][PLAN_WORD_W-1:0] word;
  } rbd_plan_entry_t;

  // Bank and uncorrectable words of an entry, reported with reason plan ECC
  typedef struct packed {
    logic                  bank;
    logic [PLAN_WORDS-1:0] unknown;
  } rbd_plan_ecc_t;

  // Plan walk response, the corrected words of an entry with its bank and
  // uncorrectable words
  typedef struct packed {
    rbd_plan_ecc_t                          ecc;
    logic [PLAN_WORDS-1:0][PLAN_WORD_W-1:0] word;
  } rbd_plan_walk_t;

  // ==========================================================================
  // Context tag and burst descriptor
  // ==========================================================================

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [GEN_W-1:0] gen;
  } rbd_tag_t;

  typedef struct packed {
    logic [ZC_INDEX_W-1:0] zc_index;  // position among the 18 lifting sizes
    logic [ZC_W-1:0]       zc;
    logic [KB_W-1:0]       kb;
    logic [KBITS_W-1:0]    k_prime;   // payload plus CRC
    logic [KBITS_W-1:0]    k;         // 10 * zc
    logic [KBITS_W-1:0]    filler;    // k - k_prime
    logic [NCB_W-1:0]      ncb;       // 50 * zc
    logic [E_W-1:0]        e;         // qm * data symbols
    logic [ROWS_W-1:0]     rows;      // active base graph rows
  } rbd_code_t;

  typedef struct packed {
    logic [ENTRY_W-1:0]         entry;
    logic [CARRIER_W-1:0]       carrier;
    logic [SLOT_INDEX_W-1:0]    slot_index;
    logic [SLOT_W-1:0]          slot;         // slot_count of the start slot
    logic [OFFSET_W-1:0]        offset;
    logic [DLEN_W-1:0]          data_len;     // D
    logic [SYMLEN_W-1:0]        burst_len;    // L
    rbd_mod_e                   modulation;
    logic [2:0]                 qm;
    logic [RATE_W-1:0]          rate_index;
    logic [RATIO_W-1:0]         ring_ratio;   // 16APSK outer/inner, UQ3.5
    logic [PAYLOAD_BYTES_W-1:0] payload_bytes;
    logic [TERMINAL_W-1:0]      terminal;
    logic [AMP_W-1:0]           amplitude;    // expected RMS, UQ12.4 LSB
    logic [SCOUNT_W-1:0]        nominal_start;  // carrier sample count
    rbd_code_t                  code;
  } rbd_desc_t;

  // ==========================================================================
  // Unit streams
  // ==========================================================================

  // Scheduler to context manager: start a burst, or end an entry that never
  // takes a context (invalid entry, slot missed, stall, superframe ended)
  typedef struct packed {
    logic          start;
    rbd_desc_t     desc;
    rbd_outcome_e  outcome;
    rbd_reason_e   reason;
    rbd_plan_ecc_t plan_ecc;
  } rbd_sched_req_t;

  // Context manager to detector
  typedef struct packed {
    rbd_tag_t  tag;
    rbd_desc_t desc;
  } rbd_win_req_t;

  // Preamble estimator to timing, and the detected end to the context manager
  typedef struct packed {
    rbd_tag_t                 tag;
    rbd_desc_t                desc;
    logic [SCOUNT_W-1:0]      start_sample;  // first preamble sample
    logic [FRAC_W-1:0]        start_frac;    // fraction of a sample
    logic signed [FREQ_W-1:0] freq;          // turns per symbol, Q0.16
    logic [PHASE_W-1:0]       phase;         // turns at preamble centre
    logic [SCOUNT_W-1:0]      end_sample;    // start_sample + 2L
  } rbd_est_t;

  // Ring read, shared by the detector and the timing engine
  typedef enum logic [1:0] {
    RING_OK      = 2'd0,
    RING_OVERRUN = 2'd1,
    RING_ECC     = 2'd2
  } rbd_ring_status_e;

  localparam int RING_WORD_SAMPLES = 4;
  localparam int RING_WORD_W = RING_WORD_SAMPLES * IQ_W;

  typedef struct packed {
    rbd_tag_t               tag;
    logic [CARRIER_W-1:0]   carrier;
    logic [SCOUNT_W-3:0]    word;  // absolute word index, sample count / 4
  } rbd_ring_req_t;

  typedef struct packed {
    rbd_tag_t                tag;
    logic [RING_WORD_W-1:0]  data;  // sample n in bits [24n +: 24], Q above I
    rbd_ring_status_e        status;
  } rbd_ring_rsp_t;

  // Ingress to ring
  typedef struct packed {
    logic [CARRIER_W-1:0]   carrier;
    logic [SCOUNT_W-3:0]    word;
    logic [RING_WORD_W-1:0] data;
  } rbd_ring_wr_t;

  // Symbols through the tracker to the demapper
  typedef enum logic [1:0] {
    SYM_PREAMBLE = 2'd0,
    SYM_PILOT    = 2'd1,
    SYM_DATA     = 2'd2
  } rbd_sym_kind_e;

  typedef struct packed {
    rbd_tag_t                   tag;
    rbd_sym_kind_e              kind;
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
    logic                       last;
  } rbd_sym_t;

  // Symbol buffer ports: timing engine writes, phase tracker reads; symbol
  // index is the position in the burst, Q above I in the data word
  typedef struct packed {
    rbd_tag_t             tag;
    logic [SREGION_W-1:0] region;
    logic [SYMLEN_W-1:0]  index;
    logic [IQ_W-1:0]      data;
  } rbd_symbuf_wr_t;

  typedef struct packed {
    rbd_tag_t             tag;
    logic [SREGION_W-1:0] region;
    logic [SYMLEN_W-1:0]  index;
  } rbd_symbuf_rd_t;

  typedef struct packed {
    rbd_tag_t        tag;
    logic [IQ_W-1:0] data;
    logic            error;  // uncorrectable or not owner
  } rbd_symbuf_rsp_t;

  // Per-context symbol progress broadcast: symbols written by the timing
  // engine, or symbols released by the phase tracker
  typedef struct packed {
    rbd_tag_t            tag;
    logic [SYMLEN_W-1:0] count;
  } rbd_sym_count_t;

  // Demapper to dematcher, one symbol of qm LLRs; bit 0 of the label in llr[0]
  typedef struct packed {
    rbd_tag_t                               tag;
    logic [QM_MAX-1:0][CH_LLR_W-1:0]           llr;
    logic                                   last;
  } rbd_llr_beat_t;

  // Dematcher to job queue
  typedef struct packed {
    rbd_tag_t             tag;
    logic [CARRIER_W-1:0] carrier;
    logic [LREGION_W-1:0] region;
    rbd_code_t            code;
  } rbd_job_t;

  // Job queue to decoder
  typedef struct packed {
    rbd_job_t            job;
    logic [ITER_W-1:0]   iter_cap;
    rbd_reason_e         cap_reason;  // which limit set the cap
    logic [1:0]          group;       // first lane group
  } rbd_dispatch_t;

  // Decoder to job queue at the end of each job, for the iteration budget
  typedef struct packed {
    rbd_tag_t             tag;
    logic [CARRIER_W-1:0] carrier;
    logic [ITER_W-1:0]    iterations;
  } rbd_job_done_t;

  // Decoder to CRC and framer: k_prime hard decisions, 64 per beat, first
  // decoded bit in bit 63 of the first beat
  typedef struct packed {
    rbd_tag_t            tag;
    logic [OUT_W-1:0]    data;
    logic                first;
    logic                last;
    logic                converged;   // exact zero syndrome
    rbd_reason_e         reason;      // cap reason when not converged
    logic [ITER_W-1:0]   iterations;
    logic [KBITS_W-1:0]  k_prime;
  } rbd_dec_beat_t;

  // Outcome claim, kill and commit
  typedef struct packed {
    rbd_tag_t     tag;
    rbd_outcome_e outcome;
    rbd_reason_e  reason;
  } rbd_claim_t;

  typedef struct packed {
    rbd_tag_t tag;
  } rbd_kill_t;

  typedef struct packed {
    logic          has_context;
    rbd_tag_t      tag;
    rbd_outcome_e  outcome;
    rbd_reason_e   reason;
    rbd_desc_t     desc;
    rbd_plan_ecc_t plan_ecc;
  } rbd_commit_t;

  // Region pools
  typedef enum logic {
    POOL_SYMBOL = 1'b0,
    POOL_LLR    = 1'b1
  } rbd_pool_e;

  typedef struct packed {
    rbd_tag_t  tag;
    rbd_pool_e pool;
  } rbd_region_req_t;

  typedef struct packed {
    rbd_tag_t        tag;
    rbd_pool_e       pool;
    logic [LREGION_W-1:0] region;
  } rbd_region_t;

  // Allocation broadcast: every unit that keeps per-context state latches
  // the descriptor here
  typedef rbd_win_req_t rbd_ctx_start_t;

  // Detected burst end, preamble estimator to context manager and detector
  typedef struct packed {
    rbd_tag_t             tag;
    logic [CARRIER_W-1:0] carrier;
    logic [SCOUNT_W-1:0]  end_sample;
  } rbd_detected_t;

  // Region grant and release events from the context manager, seen by the
  // burst memories' owner tables
  typedef struct packed {
    logic        grant;  // 1 grant, 0 release
    rbd_region_t region;
  } rbd_region_event_t;

  // LLR pool loader port: one row of 32 LLRs (positions 32*row to 32*row+31)
  localparam int LOAD_LLRS = 32;
  localparam int LLR_ROW_W = 8;

  typedef struct packed {
    rbd_tag_t             tag;
    logic [LREGION_W-1:0] region;
    logic [LLR_ROW_W-1:0] row;
  } rbd_llr_load_req_t;

  typedef struct packed {
    rbd_tag_t                         tag;
    logic [LOAD_LLRS-1:0][CH_LLR_W-1:0] llr;
    logic                             error;  // uncorrectable or not owner
  } rbd_llr_load_rsp_t;

  // Plan window access from the register file
  typedef struct packed {
    logic                   write;
    logic                   active;  // 0 shadow bank, 1 active bank
    logic [ENTRY_W-1:0]     entry;
    logic [1:0]             word;
    logic [PLAN_WORD_W-1:0] wdata;
  } rbd_plan_req_t;

  typedef struct packed {
    logic [PLAN_WORD_W-1:0] rdata;
    logic                   error;
  } rbd_plan_rsp_t;

  // Per-burst measurements for the report
  typedef enum logic [2:0] {
    MET_ESN0       = 3'd0,  // dB, signed Q8.8
    MET_FREQ       = 3'd1,  // turns per symbol, signed Q0.16
    MET_TIMING     = 3'd2,  // samples from nominal start, signed Q8.8
    MET_POWER      = 3'd3,  // dB from expected, signed Q8.8
    MET_ITERATIONS = 3'd4,
    MET_SLIPS      = 3'd5,
    MET_NOISE      = 3'd6   // noise power, unsigned, LSB squared
  } rbd_metric_e;

  typedef struct packed {
    rbd_tag_t              tag;
    rbd_metric_e           kind;
    logic [METRIC_W-1:0]   value;
  } rbd_metric_t;

  // Memory error events for the error log
  typedef enum logic [2:0] {
    MEM_PLAN    = 3'd0,
    MEM_RING    = 3'd1,
    MEM_SYMBUF  = 3'd2,
    MEM_LLR     = 3'd3,
    MEM_DECODER = 3'd4,
    MEM_DETECT  = 3'd5,
    MEM_STATE   = 3'd6
  } rbd_mem_e;

  // State RAM events name their unit in the top bits of the address and the
  // context in the low bits
  typedef enum logic [2:0] {
    STATE_TIMING        = 3'd0,
    STATE_TRACK_MEASURE = 3'd1,
    STATE_TRACK_EMIT    = 3'd2,
    STATE_DEMAPPER      = 3'd3,
    STATE_JOB_QUEUE     = 3'd4,
    STATE_REPORT        = 3'd5,
    STATE_CONTEXT       = 3'd6
  } rbd_state_unit_e;

  localparam int STATE_UNIT_LSB = 13;

  typedef struct packed {
    rbd_mem_e    mem;
    logic        uncorrectable;
    logic [15:0] address;
    logic [7:0]  syndrome;
    rbd_tag_t    tag;
  } rbd_mem_event_t;

  // Runtime settings from the register file
  typedef struct packed {
    logic                             enable;
    logic                             scrub_enable;
    logic [RBD_CFG_DEFAULT.NUM_CARRIERS-1:0] carrier_enable;
    logic [7:0]                       detect_factor;    // UQ4.4
    logic [14:0]                      watchdog;         // clocks
    logic [15:0]                      stall_timeout;    // clocks
    logic [15:0]                      decode_deadline;  // clocks
    logic [ITER_W-1:0]                max_iterations;
    logic [19:0]                      iteration_budget; // per superframe
    logic [15:0]                      carrier_share;    // per carrier
    logic [2:0]                       norm_factor;      // eighths
    logic [3:0]                       loop_kp_shift;
    logic [3:0]                       loop_ki_shift;
    logic [7:0]                       noise_shift;
  } rbd_ctrl_t;

  // ==========================================================================
  // Register map (byte addresses)
  // ==========================================================================

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CTRL = 16'h0004;
  localparam logic [15:0] REG_CARRIER_EN = 16'h0008;
  localparam logic [15:0] REG_DETECT = 16'h000C;
  localparam logic [15:0] REG_WATCHDOG = 16'h0010;
  localparam logic [15:0] REG_STALL = 16'h0014;
  localparam logic [15:0] REG_DEADLINE = 16'h0018;
  localparam logic [15:0] REG_ITER_MAX = 16'h001C;
  localparam logic [15:0] REG_ITER_BUDGET = 16'h0020;
  localparam logic [15:0] REG_ITER_SHARE = 16'h0024;
  localparam logic [15:0] REG_NORM = 16'h0028;
  localparam logic [15:0] REG_LOOP = 16'h002C;
  localparam logic [15:0] REG_NOISE = 16'h0030;
  localparam logic [15:0] REG_PLAN_CTRL = 16'h0040;
  localparam logic [15:0] REG_PLAN_COUNT = 16'h0044;
  localparam logic [15:0] REG_PLAN_ACTIVE_COUNT = 16'h0048;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0050;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0054;
  localparam logic [15:0] REG_STATUS_THRESH = 16'h0058;
  localparam logic [15:0] REG_STATUS_LEVEL = 16'h005C;
  localparam logic [15:0] REG_STATUS_DATA0 = 16'h0060;
  localparam logic [15:0] REG_STATUS_DATA3 = 16'h006C;
  localparam logic [15:0] REG_STREAM_LOST = 16'h0070;
  localparam logic [15:0] REG_STATUS_LOST = 16'h0074;
  localparam logic [15:0] REG_SAMPLES_DROPPED = 16'h0078;
  localparam logic [15:0] REG_CORRECTED = 16'h007C;
  localparam logic [15:0] REG_ERRLOG_COUNT = 16'h0080;
  localparam logic [15:0] REG_ERRLOG_BASE = 16'h0100;  // 16 x 2 words
  localparam logic [15:0] REG_STATS_BASE = 16'h0400;  // carrier * 32 + outcome * 4
  localparam logic [15:0] PLAN_SHADOW_BASE = 16'h4000;  // entry * 16 + word * 4
  localparam logic [15:0] PLAN_ACTIVE_BASE = 16'h6000;

  localparam logic [31:0] RBD_ID = 32'h5242_4401;

  localparam int WATCHDOG_MAX = 19500;

  // ==========================================================================
  // Register fields
  // ==========================================================================

  localparam logic [15:0] REG_UNCORRECTED = 16'h0084;
  localparam logic [15:0] REG_ERRLOG_CLEAR = 16'h0088;
  localparam logic [15:0] REG_MEM_LOST = 16'h0090;
  localparam logic [15:0] REG_ERRLOG_LAST = 16'h017C;
  localparam logic [15:0] REG_STATS_LAST = 16'h05FC;
  localparam logic [15:0] PLAN_SHADOW_LAST = 16'h5FFC;
  localparam logic [15:0] PLAN_ACTIVE_LAST = 16'h7FFC;

  // REG_CTRL
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int CTRL_SCRUB_BIT = 1;

  // REG_LOOP
  localparam int LOOP_KP_LSB = 0;  // 4 bits
  localparam int LOOP_KI_LSB = 4;  // 4 bits

  // REG_PLAN_CTRL
  localparam int PLAN_SWAP_BIT = 0;  // W1S, reads as pending
  localparam int PLAN_PENDING_BIT = 1;
  localparam int PLAN_FLUSHING_BIT = 2;
  localparam int PLAN_BANK_BIT = 3;  // index of the active bank

  // REG_IRQ_STATUS and REG_IRQ_ENABLE
  localparam int IRQ_STATUS_THRESH = 0;
  localparam int IRQ_STATUS_OVERFLOW = 1;
  localparam int IRQ_ERRLOG = 2;
  localparam int IRQ_UNCORRECTABLE = 3;
  localparam int IRQ_SWAP_DONE = 4;
  localparam int IRQ_INPUT_ERROR = 5;
  localparam int IRQ_W = 6;

  // REG_ERRLOG_COUNT
  localparam int ERRLOG_HELD_LSB = 0;  // 5 bits, entries held
  localparam int ERRLOG_MISSED_LSB = 16;  // 16 bits, saturating

  // REG_ERRLOG_CLEAR
  localparam int ERRLOG_CLEAR_BIT = 0;  // write 1, reads as zero

  // Error log entry n: word 0 at REG_ERRLOG_BASE + 8n, word 1 at + 4
  localparam int ERRLOG_ENTRIES = 16;
  localparam int ELW0_ADDRESS_LSB = 0;  // 16 bits
  localparam int ELW0_SYNDROME_LSB = 16;  // 8 bits
  localparam int ELW0_MEM_LSB = 24;  // 3 bits, rbd_mem_e
  localparam int ELW0_UNCORR_BIT = 27;
  localparam int ELW1_CTX_LSB = 0;  // CTX_W bits
  localparam int ELW1_GEN_LSB = 8;  // GEN_W bits

  // ==========================================================================
  // Status FIFO report, four 32-bit words
  // ==========================================================================

  localparam int REPORT_WORDS = 4;
  localparam int REPORT_W = REPORT_WORDS * 32;

  // Word 0
  localparam int RW0_SLOT_LSB = 0;  // slot index in the superframe, 16 bits
  localparam int RW0_TERMINAL_LSB = 16;  // 16 bits
  // Word 1
  localparam int RW1_CARRIER_LSB = 0;  // 4 bits
  localparam int RW1_ENTRY_LSB = 4;  // plan entry, 9 bits
  localparam int RW1_OUTCOME_LSB = 13;  // 3 bits
  localparam int RW1_REASON_LSB = 16;  // 5 bits
  localparam int RW1_ITER_LSB = 21;  // 6 bits
  localparam int RW1_SLIPS_LSB = 27;  // 5 bits, saturating
  // Word 2
  localparam int RW2_ESN0_LSB = 0;  // dB, signed Q8.8
  localparam int RW2_FREQ_LSB = 16;  // turns per symbol, signed Q0.16
  // Word 3
  localparam int RW3_TIMING_LSB = 0;  // samples from nominal start, signed Q8.8
  localparam int RW3_POWER_LSB = 16;  // dB from expected, signed Q8.8
  // Word 2 with reason plan ECC, which has no measurements
  localparam int RW2_UNKNOWN_LSB = 0;  // uncorrectable plan words, 4 bits
  localparam int RW2_BANK_BIT = 4;  // plan bank of the entry

  localparam int SLIPS_W = 5;

  // ==========================================================================
  // Output status word
  // ==========================================================================

  localparam int SW_SLOT_LSB = 0;  // slot index, 16 bits
  localparam int SW_TERMINAL_LSB = 16;  // 16 bits
  localparam int SW_CARRIER_LSB = 32;  // 4 bits
  localparam int SW_OUTCOME_LSB = 36;  // 3 bits
  localparam int SW_REASON_LSB = 39;  // 5 bits
  localparam int SW_ITER_LSB = 44;  // 6 bits
  localparam int SW_BYTES_LSB = 50;  // payload bytes sent ahead of it, 8 bits
  localparam int SW_UNKNOWN_LSB = 58;  // uncorrectable plan words, 4 bits
  localparam int SW_RSVD_LSB = 62;  // reserved, zero

  // Report to framer, one status word per committed outcome
  typedef struct packed {
    rbd_tag_t         tag;
    logic [OUT_W-1:0] word;
  } rbd_status_beat_t;

  // Measurement and memory error sources at the top level
  localparam int NUM_METRIC_PORTS = 5;
  localparam int NUM_MEM_PORTS = 6;

  // Memory events a source can lose in one clock. The decoder can drop 59
  // bad words in each of its four lane groups and one held event per group.
  localparam int MEM_LOST_W = 8;

  // ==========================================================================
  // RAM wrapper read latency
  // ==========================================================================

  // Clocks from a wrapper's read enable to its read data. A macro's read data
  // is registered beside the macro and the row is selected in the next clock.
  localparam int RAM_FLOP_LIMIT_BITS = 4096;

  function automatic int ram_read_latency(int width, int depth);
    return (width * depth > RAM_FLOP_LIMIT_BITS) ? 2 : 1;
  endfunction

endpackage
