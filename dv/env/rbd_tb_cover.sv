// ============================================================================
// rbd_tb_cover.sv : functional coverage at the rbd_top ports
// ============================================================================

module rbd_tb_cover
  import rbd_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             sf_pulse,
    input logic [     15:0] paddr,
    input logic             psel,
    input logic             penable,
    input logic             pwrite,
    input logic [     31:0] pwdata,
    input logic             pready,
    input logic [     31:0] prdata,
    input logic             pslverr,
    input logic             m_axis_tvalid,
    input logic             m_axis_tready,
    input logic [OUT_W-1:0] m_axis_tdata,
    input logic             m_axis_tlast,
    input logic             m_axis_tuser
);

  localparam int PLAN_ENTRIES = 512;
  localparam int ENTRY_BYTES = 16;
  localparam int SINGLE_ZC = 40;
  localparam int PAIR_ZC = 80;
  localparam int LIFTING_SIZES = 18;
  localparam int LIFTING[LIFTING_SIZES] = '{
      36,
      40,
      44,
      48,
      52,
      56,
      60,
      64,
      72,
      80,
      88,
      96,
      104,
      112,
      120,
      128,
      144,
      160
  };

  // ==========================================================================
  // Port events
  // ==========================================================================

  logic apb_done;
  logic apb_write;
  logic apb_read;
  logic status_beat;

  assign apb_done    = rst_n && psel && penable && pready;
  assign apb_write   = apb_done && pwrite && !pslverr;
  assign apb_read    = apb_done && !pwrite;
  assign status_beat = rst_n && m_axis_tvalid && m_axis_tready && m_axis_tuser && m_axis_tlast;

  // ==========================================================================
  // Code parameters of each terminal
  // ==========================================================================

  // Plan word 1 of every shadow entry, found again through the terminal of
  // its word 2 when the burst's status word arrives. A terminal used twice
  // with different codes is counted with its latest entry.
  logic [31:0] entry_code    [int];
  logic [15:0] entry_terminal[int];
  logic [31:0] terminal_code [int];

  always @(posedge clk) begin
    if (apb_write && paddr >= PLAN_SHADOW_BASE &&
        int'(paddr - PLAN_SHADOW_BASE) < PLAN_ENTRIES * ENTRY_BYTES) begin
      int entry;
      entry = int'(paddr - PLAN_SHADOW_BASE) / ENTRY_BYTES;
      if (paddr[3:2] == 2'd1) entry_code[entry] = pwdata;
      if (paddr[3:2] == 2'd2) entry_terminal[entry] = pwdata[15:0];
      if (entry_code.exists(entry) && entry_terminal.exists(entry))
        terminal_code[int'(entry_terminal[entry])] = entry_code[entry];
    end
  end

  function automatic int lifting_size(int bytes);
    int length = 8 * bytes + 16;
    int columns = length > 640 ? 10 : length > 560 ? 9 : length > 192 ? 8 : 6;
    foreach (LIFTING[index]) begin
      if (columns * LIFTING[index] >= length) return LIFTING[index];
    end
    return 0;
  endfunction

  // ==========================================================================
  // Outcomes
  // ==========================================================================

  // Outcomes are taken from both the output stream and the status FIFO,
  // because a status word dropped from a held stream (STREAM_LOST) reaches
  // only the FIFO. An empty FIFO reads as zero, so a zero report word 1 is
  // not sampled. That value is a decoded burst with no reason on carrier 0,
  // a bin that the stream hits anyway.
  logic [2:0] outcome;
  logic [4:0] reason;
  logic [3:0] carrier;
  logic       report_read;

  assign report_read = apb_read && paddr == REG_STATUS_DATA0 + 16'd4 && prdata != '0;

  covergroup outcome_cg;
    option.per_instance = 1;
    cp_outcome_reason: coverpoint {outcome, reason} {
      bins decoded = {{OUT_DECODED, RSN_NONE}};
      bins crc_fail = {{OUT_CRC_FAIL, RSN_NONE}};
      bins iteration_maximum = {{OUT_NOT_CONVERGED, RSN_ITER_MAX}};
      bins iteration_budget = {{OUT_NOT_CONVERGED, RSN_ITER_BUDGET}};
      bins iteration_deadline = {{OUT_NOT_CONVERGED, RSN_ITER_DEADLINE}};
      bins no_burst = {{OUT_NO_BURST, RSN_DETECT}};
      bins no_context = {{OUT_LATE, RSN_NO_CONTEXT}};
      bins ring_overrun = {{OUT_LATE, RSN_RING_OVERRUN}};
      bins input_stall = {{OUT_LATE, RSN_INPUT_STALL}};
      bins queue_deadline = {{OUT_LATE, RSN_QUEUE_DEADLINE}};
      bins watchdog = {{OUT_LATE, RSN_WATCHDOG}};
      bins slot_missed = {{OUT_LATE, RSN_SLOT_MISSED}};
      bins superframe_ended = {{OUT_LATE, RSN_SF_ENDED}};
      bins plan_ecc = {{OUT_MEM_ERROR, RSN_PLAN_ECC}};
      bins plan_range = {{OUT_MEM_ERROR, RSN_PLAN_RANGE}};
      bins plan_carrier = {{OUT_MEM_ERROR, RSN_PLAN_CARRIER}};
      bins plan_length = {{OUT_MEM_ERROR, RSN_PLAN_LENGTH}};
      bins plan_rate = {{OUT_MEM_ERROR, RSN_PLAN_RATE}};
      bins plan_overlap = {{OUT_MEM_ERROR, RSN_PLAN_OVERLAP}};
      bins ring_ecc = {{OUT_MEM_ERROR, RSN_RING_ECC}};
      bins symbol_ecc = {{OUT_MEM_ERROR, RSN_SYMBUF_ECC}};
      bins llr_ecc = {{OUT_MEM_ERROR, RSN_LLR_ECC}};
      bins decoder_ecc = {{OUT_MEM_ERROR, RSN_DECODER_ECC}};
    }
    cp_carrier: coverpoint carrier;
  endgroup

  // ==========================================================================
  // Code of each burst that reached the decoder
  // ==========================================================================

  logic [ 1:0] modulation;
  logic [ 3:0] rate;
  logic [ 7:0] bytes;
  int          zc;

  covergroup code_cg;
    option.per_instance = 1;
    cp_modulation: coverpoint modulation {
      bins qpsk = {0};
      bins psk8 = {1};
      bins apsk16 = {2};
    }
    cp_rate: coverpoint rate {bins index[] = {[0 : 8]};}
    x_modulation_rate: cross cp_modulation, cp_rate;
    cp_lifting: coverpoint zc {
      bins size[] = {36, 40, 44, 48, 52, 56, 60, 64, 72, 80, 88, 96, 104, 112, 120, 128, 144, 160};
    }
    cp_payload: coverpoint bytes {
      bins smallest = {32};
      bins low = {[33 : 95]};
      bins middle = {[96 : 128]};
      bins high = {[129 : 191]};
      bins largest = {192};
    }
    cp_span: coverpoint zc {
      bins alone = {[1 : SINGLE_ZC]};
      bins pair = {[SINGLE_ZC + 1 : PAIR_ZC]};
      bins all_four = {[PAIR_ZC + 1 : 160]};
    }
  endgroup

  // ==========================================================================
  // Plan swap against the superframe pulse
  // ==========================================================================

  // Clocks from the last pulse to a swap request, and from a request to the
  // pulse that takes it, zero when both fall in one clock
  logic swap_write;
  int   since_pulse;
  int   since_swap;
  logic swap_waiting;
  int   swap_position;
  int   pulse_distance;

  assign swap_write = apb_write && paddr == REG_PLAN_CTRL && pwdata[PLAN_SWAP_BIT];
  assign swap_position = sf_pulse ? 0 : since_pulse;
  assign pulse_distance = swap_write ? 0 : since_swap;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_pulse  <= 1 << 20;
      since_swap   <= 0;
      swap_waiting <= 1'b0;
    end else begin
      since_pulse <= sf_pulse ? 1 : since_pulse + 1;
      since_swap  <= swap_write ? 1 : since_swap + 1;
      if (sf_pulse) swap_waiting <= 1'b0;
      else if (swap_write) swap_waiting <= 1'b1;
    end
  end

  covergroup swap_cg;
    option.per_instance = 1;
    cp_after_pulse: coverpoint swap_position {
      bins same_clock = {0};
      bins next_clock = {1};
      bins early = {[2 : 16]};
      bins later = {[17 : $]};
    }
  endgroup

  covergroup pulse_cg;
    option.per_instance = 1;
    cp_before_pulse: coverpoint pulse_distance {
      bins same_clock = {0};
      bins previous_clock = {1};
      bins close = {[2 : 16]};
      bins earlier = {[17 : $]};
    }
  endgroup

  // ==========================================================================
  // Error log entries and interrupts
  // ==========================================================================

  // A held entry has a nonzero syndrome, so reads past the last entry, which
  // return zero, are not sampled
  logic errlog_read;
  logic irq_read;

  assign errlog_read = apb_read && paddr >= REG_ERRLOG_BASE && paddr <= REG_ERRLOG_LAST &&
      paddr[2] == 1'b0 && prdata[23:16] != '0;
  assign irq_read = apb_read && paddr == REG_IRQ_STATUS;

  covergroup errlog_cg;
    option.per_instance = 1;
    cp_memory: coverpoint prdata[26:24] {
      bins plan = {0};
      bins ring = {1};
      bins symbol = {2};
      bins llr = {3};
      bins decoder = {4};
      bins detector = {5};
    }
    cp_uncorrectable: coverpoint prdata[27] {
      bins correctable = {0};
      bins uncorrectable = {1};
    }
    x_memory_kind: cross cp_memory, cp_uncorrectable;
  endgroup

  covergroup irq_cg;
    option.per_instance = 1;
    cp_threshold: coverpoint prdata[0] {bins set = {1};}
    cp_overflow: coverpoint prdata[1] {bins set = {1};}
    cp_errlog: coverpoint prdata[2] {bins set = {1};}
    cp_uncorrectable: coverpoint prdata[3] {bins set = {1};}
    cp_swap_done: coverpoint prdata[4] {bins set = {1};}
    cp_input_error: coverpoint prdata[5] {bins set = {1};}
  endgroup

  outcome_cg outcome_cover = new();
  code_cg    code_cover = new();
  swap_cg    swap_cover = new();
  pulse_cg   pulse_cover = new();
  errlog_cg  errlog_cover = new();
  irq_cg     irq_cover = new();

  // ==========================================================================
  // Sampling
  // ==========================================================================

  always @(posedge clk) begin
    if (status_beat) begin
      outcome = m_axis_tdata[38:36];
      reason  = m_axis_tdata[43:39];
      carrier = m_axis_tdata[35:32];
      outcome_cover.sample();
      if (outcome <= OUT_NOT_CONVERGED && terminal_code.exists(int'(m_axis_tdata[31:16]))) begin
        logic [31:0] code;
        code       = terminal_code[int'(m_axis_tdata[31:16])];
        modulation = code[13:12];
        rate       = code[17:14];
        bytes      = code[25:18];
        zc         = lifting_size(int'(bytes));
        code_cover.sample();
      end
    end
    if (report_read) begin
      outcome = prdata[15:13];
      reason  = prdata[20:16];
      carrier = prdata[3:0];
      outcome_cover.sample();
    end
    if (swap_write) swap_cover.sample();
    if (rst_n && sf_pulse && (swap_waiting || swap_write)) pulse_cover.sample();
    if (errlog_read) errlog_cover.sample();
    if (irq_read) irq_cover.sample();
  end

endmodule

// ============================================================================
// Instance in the top-level environment
// ============================================================================

bind rbd_tb_top_env rbd_tb_cover port_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .sf_pulse     (dut_sf_pulse),
    .paddr        (apb.paddr),
    .psel         (apb.psel),
    .penable      (apb.penable),
    .pwrite       (apb.pwrite),
    .pwdata       (apb.pwdata),
    .pready       (apb.pready),
    .prdata       (apb.prdata),
    .pslverr      (apb.pslverr),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser)
);
