// ============================================================================
// rbd_plan_table.sv : double-buffered plan entries with SECDED and scrubbing
// ============================================================================

module rbd_plan_table
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG        = RBD_CFG_DEFAULT,
    parameter type      plan_req_t = rbd_plan_req_t,
    parameter type      plan_rsp_t = rbd_plan_rsp_t,
    parameter type      walk_rsp_t = rbd_plan_walk_t
) (
    input logic      clk,
    input logic      rst_n,
    input rbd_ctrl_t ctrl,
    input logic      sf_pulse,

    // Register file window
    input  logic                    plan_req_valid,
    output logic                    plan_req_ready,
    input  plan_req_t               plan_req,
    output logic                    plan_rsp_valid,
    output plan_rsp_t               plan_rsp,
    input  logic                    count_wr_valid,
    input  logic      [COUNT_W-1:0] count_wr,
    output logic                    count_wr_refused,
    input  logic                    swap_req,

    // Scheduler walk
    input  logic                    walk_req_valid,
    output logic                    walk_req_ready,
    input  logic      [ENTRY_W-1:0] walk_req,
    output logic                    walk_rsp_valid,
    output walk_rsp_t               walk_rsp,
    input  logic                    flush_done,

    // Bank state
    output logic               active_bank,
    output logic [COUNT_W-1:0] active_count,
    output logic [COUNT_W-1:0] shadow_count,
    output logic               swap_pending,
    output logic               flushing,
    output logic               swap_done,

    // Memory errors
    output logic                            mem_event_valid,
    input  logic                            mem_event_ready,
    output rbd_mem_event_t                  mem_event,
    output logic           [MEM_LOST_W-1:0] mem_event_lost,

    output logic sweep_done
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int ENTRIES = int'(CFG.PLAN_ENTRIES);
  localparam int DEPTH = 2 * ENTRIES;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WORD_INDEX_W = $clog2(PLAN_WORDS);
  localparam int CHECK_W = PLAN_CODE_W - PLAN_WORD_W;
  localparam int EVENT_DEPTH = 5;

  typedef logic [PLAN_WORDS-1:0][PLAN_CODE_W-1:0] entry_code_t;

  // ==========================================================================
  // Sweep
  // ==========================================================================

  logic [ADDR_W-1:0] sweep_addr;
  logic              sweeping;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr <= '0;
      sweeping   <= 1'b1;
      sweep_done <= 1'b0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == ADDR_W'(unsigned'(DEPTH - 1))) begin
        sweeping   <= 1'b0;
        sweep_done <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Banks, counts and swap
  // ==========================================================================

  logic [COUNT_W-1:0] bank_count    [2];
  logic               swap_at_flush;
  logic               refuse;

  assign active_count     = bank_count[active_bank];
  assign shadow_count     = bank_count[!active_bank];
  assign refuse           = swap_pending || flushing;
  assign count_wr_refused = refuse || count_wr > COUNT_W'(unsigned'(ENTRIES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank   <= 1'b0;
      bank_count[0] <= '0;
      bank_count[1] <= '0;
      swap_pending  <= 1'b0;
      swap_at_flush <= 1'b0;
      flushing      <= 1'b0;
      swap_done     <= 1'b0;
    end else begin
      swap_done <= 1'b0;
      if (count_wr_valid && !count_wr_refused) begin
        bank_count[!active_bank] <= count_wr;
      end
      if (flush_done) begin
        flushing <= 1'b0;
        if (swap_at_flush) begin
          active_bank   <= !active_bank;
          swap_pending  <= 1'b0;
          swap_at_flush <= 1'b0;
          swap_done     <= 1'b1;
        end
      end else if (sf_pulse && !flushing) begin
        flushing      <= 1'b1;
        swap_at_flush <= swap_pending;
      end
      if (swap_req && sweep_done) begin
        swap_pending <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Register file access
  // ==========================================================================

  logic                    apb_accept;
  logic                    apb_read;
  logic                    apb_write;
  logic                    apb_refused;
  logic [      ADDR_W-1:0] apb_addr;
  logic [ PLAN_CODE_W-1:0] apb_code;
  logic                    read_pending;

  assign plan_req_ready = sweep_done && !read_pending;
  assign apb_accept     = plan_req_valid && plan_req_ready;
  assign apb_read       = apb_accept && !plan_req.write;
  // A flush with no swap pending leaves the shadow bank where it is, so its
  // entries stay writable. The count is refused for the whole flush.
  assign apb_refused    = plan_req.active || swap_pending;
  assign apb_write      = apb_accept && plan_req.write && !apb_refused;
  assign apb_addr       = {plan_req.active ? active_bank : !active_bank, plan_req.entry};

  rbd_secded_enc #(
      .DATA_W(PLAN_WORD_W)
  ) u_enc (
      .data(plan_req.wdata),
      .code(apb_code)
  );

  // ==========================================================================
  // RAM ports
  // ==========================================================================

  typedef enum logic [1:0] {
    SCRUB_READ,
    SCRUB_WAIT,
    SCRUB_WRITE
  } scrub_state_e;

  logic                                       event_found;
  rbd_mem_event_t                             event_next;
  logic                                       event_push;
  logic                                       event_ready;
  rbd_mem_event_t                             event_in;
  logic           [$clog2(EVENT_DEPTH+1)-1:0] event_level;
  logic           [         WORD_INDEX_W-1:0] event_word;

  scrub_state_e                               scrub_state;
  logic           [               ADDR_W-1:0] scrub_addr;
  logic                                       scrub_read;
  logic                                       scrub_write;
  logic           [           PLAN_WORDS-1:0] scrub_pending;
  entry_code_t                                scrub_code;

  logic                                       event_room;
  logic                                       rd_en;
  logic           [               ADDR_W-1:0] rd_addr;
  entry_code_t                                rd_data;
  logic           [           PLAN_WORDS-1:0] wr_en;
  logic           [               ADDR_W-1:0] wr_addr       [PLAN_WORDS];
  entry_code_t                                wr_data;

  localparam int RAM_LATENCY = ram_read_latency(PLAN_CODE_W, DEPTH);

  // Walk and scrub reads wait while the event queue could not take the
  // events of the reads and the event register already in flight and their
  // own
  assign event_room = event_level <=
      ($clog2(EVENT_DEPTH + 1))'(unsigned'(EVENT_DEPTH - RAM_LATENCY - 2));
  assign walk_req_ready = sweep_done && !apb_read && event_room;
  assign scrub_read     = scrub_state == SCRUB_READ && ctrl.scrub_enable && sweep_done
      && !apb_read && !walk_req_valid && event_room;
  assign scrub_write = scrub_state == SCRUB_WRITE && !apb_write;

  always_comb begin
    rd_en   = apb_read || (walk_req_valid && walk_req_ready) || scrub_read;
    rd_addr = scrub_addr;
    if (apb_read) rd_addr = apb_addr;
    else if (walk_req_valid) rd_addr = {active_bank, walk_req};

    for (int w = 0; w < PLAN_WORDS; w++) begin
      wr_en[w]   = 1'b0;
      wr_addr[w] = scrub_addr;
      wr_data[w] = scrub_code[w];
      if (sweeping) begin
        wr_en[w]   = 1'b1;
        wr_addr[w] = sweep_addr;
        wr_data[w] = '0;
      end else if (apb_write && plan_req.word == WORD_INDEX_W'(unsigned'(w))) begin
        wr_en[w]   = 1'b1;
        wr_addr[w] = apb_addr;
        wr_data[w] = apb_code;
      end else if (scrub_write && scrub_pending[w]) begin
        wr_en[w] = 1'b1;
      end
    end
  end

  for (genvar w = 0; w < PLAN_WORDS; w++) begin : g_ram
    rbd_ram_2p #(
        .WIDTH       (PLAN_CODE_W),
        .DEPTH       (DEPTH),
        .SIZE_LATENCY(1'b1)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (wr_en[w]),
        .wr_addr(wr_addr[w]),
        .wr_data(wr_data[w]),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data[w])
    );
  end

  // ==========================================================================
  // Correction
  // ==========================================================================

  // Read details travel beside the RAMs, and the words are decoded in the
  // clock they leave the wrappers
  logic [RAM_LATENCY-1:0]                   stage_walk;
  logic [RAM_LATENCY-1:0]                   stage_scrub;
  logic [RAM_LATENCY-1:0]                   stage_apb_read;
  logic [RAM_LATENCY-1:0][      ADDR_W-1:0] stage_addr;
  logic [RAM_LATENCY-1:0][WORD_INDEX_W-1:0] stage_word;
  logic                                     check_walk;
  logic                                     check_scrub;
  logic                                     check_apb_read;
  logic [     ADDR_W-1:0]                   check_addr;
  logic [WORD_INDEX_W-1:0]                  check_word;
  logic [ PLAN_WORDS-1:0][ PLAN_WORD_W-1:0] corrected;
  logic [ PLAN_WORDS-1:0][     CHECK_W-1:0] syndrome;
  logic [ PLAN_WORDS-1:0]                   single_error;
  logic [ PLAN_WORDS-1:0]                   double_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_walk     <= '0;
      stage_scrub    <= '0;
      stage_apb_read <= '0;
    end else begin
      stage_walk[0]     <= walk_req_valid && walk_req_ready;
      stage_scrub[0]    <= scrub_read;
      stage_apb_read[0] <= apb_read;
      for (int stage = 1; stage < RAM_LATENCY; stage++) begin
        stage_walk[stage]     <= stage_walk[stage-1];
        stage_scrub[stage]    <= stage_scrub[stage-1];
        stage_apb_read[stage] <= stage_apb_read[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_addr[0] <= rd_addr;
    stage_word[0] <= plan_req.word;
    for (int stage = 1; stage < RAM_LATENCY; stage++) begin
      stage_addr[stage] <= stage_addr[stage-1];
      stage_word[stage] <= stage_word[stage-1];
    end
  end

  assign check_walk     = stage_walk[RAM_LATENCY-1];
  assign check_scrub    = stage_scrub[RAM_LATENCY-1];
  assign check_apb_read = stage_apb_read[RAM_LATENCY-1];
  assign check_addr     = stage_addr[RAM_LATENCY-1];
  assign check_word     = stage_word[RAM_LATENCY-1];

  for (genvar w = 0; w < PLAN_WORDS; w++) begin : g_dec
    rbd_secded_dec #(
        .DATA_W(PLAN_WORD_W)
    ) u_dec (
        .code        (rd_data[w]),
        .data        (corrected[w]),
        .syndrome    (syndrome[w]),
        .single_error(single_error[w]),
        .double_error(double_error[w])
    );
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  // A write is answered one clock after the request, a read from the
  // response register after the decode. No request is taken while a read is
  // in flight.
  plan_rsp_t plan_rsp_next;

  assign read_pending = stage_apb_read != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_rsp_valid <= 1'b0;
      plan_rsp_valid <= 1'b0;
    end else begin
      walk_rsp_valid <= check_walk;
      plan_rsp_valid <= check_apb_read || (apb_accept && plan_req.write);
    end
  end

  always_comb begin
    plan_rsp_next = '0;
    if (check_apb_read) begin
      plan_rsp_next.rdata = corrected[check_word];
      plan_rsp_next.error = double_error[check_word];
    end else begin
      plan_rsp_next.error = apb_refused;
    end
  end

  always_ff @(posedge clk) begin
    walk_rsp.ecc.bank    <= check_addr[ADDR_W-1];
    walk_rsp.ecc.unknown <= double_error;
    walk_rsp.word        <= corrected;
    plan_rsp             <= plan_rsp_next;
  end

  // ==========================================================================
  // Scrubber
  // ==========================================================================

  logic [PLAN_WORDS-1:0] write_hit;

  // Any write that reaches a word after the scrubber read it wins
  always_comb begin
    for (int w = 0; w < PLAN_WORDS; w++) begin
      write_hit[w] = apb_write && plan_req.word == WORD_INDEX_W'(unsigned'(w)) && apb_addr == scrub_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_state   <= SCRUB_READ;
      scrub_addr    <= '0;
      scrub_pending <= '0;
    end else begin
      unique case (scrub_state)
        SCRUB_READ: begin
          if (scrub_read) begin
            scrub_state   <= SCRUB_WAIT;
            scrub_pending <= ~write_hit;
          end
        end
        SCRUB_WAIT: begin
          if (!check_scrub) begin
            scrub_pending <= scrub_pending & ~write_hit;
          end else if (|(scrub_pending & single_error & ~write_hit)) begin
            scrub_state   <= SCRUB_WRITE;
            scrub_pending <= scrub_pending & single_error & ~write_hit;
          end else begin
            scrub_state   <= SCRUB_READ;
            scrub_pending <= scrub_pending & single_error & ~write_hit;
            scrub_addr    <= scrub_addr + 1'b1;
          end
        end
        SCRUB_WRITE: begin
          scrub_pending <= scrub_pending & ~write_hit;
          if (scrub_write) begin
            scrub_state <= SCRUB_READ;
            scrub_addr  <= scrub_addr + 1'b1;
          end
        end
      endcase
    end
  end

  logic [PLAN_WORDS-1:0][PLAN_WORD_W-1:0] scrub_data;

  // The corrected word is held and encoded again on its way to the write,
  // because decoding and encoding after the macro read do not fit one clock
  for (genvar w = 0; w < PLAN_WORDS; w++) begin : g_scrub_enc
    always_ff @(posedge clk) begin
      if (check_scrub) scrub_data[w] <= corrected[w];
    end

    rbd_secded_enc #(
        .DATA_W(PLAN_WORD_W)
    ) u_scrub_enc (
        .data(scrub_data[w]),
        .code(scrub_code[w])
    );
  end

  always_comb begin
    event_word = '0;
    for (int w = PLAN_WORDS - 1; w >= 0; w--) begin
      if (single_error[w] || double_error[w]) event_word = WORD_INDEX_W'(unsigned'(w));
    end
    event_next               = '0;
    event_next.mem           = MEM_PLAN;
    event_next.uncorrectable = |double_error;
    event_next.address       = 16'({check_addr, event_word});
    event_next.syndrome      = 8'(syndrome[event_word]);
  end

  // The walk and the scrubber never read in the same clock, and an error
  // that the walk corrects is logged as well
  assign event_found = (check_scrub || check_walk) && |(single_error | double_error);

  // A read logs its lowest bad word only, so the other bad words of the
  // entry are counted as lost
  logic [MEM_LOST_W-1:0] bad_words;

  always_comb begin
    bad_words = '0;
    for (int w = 0; w < PLAN_WORDS; w++) begin
      bad_words = bad_words + MEM_LOST_W'(single_error[w] || double_error[w]);
    end
  end

  // Events are registered before the queue to keep the decoder off its input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_push     <= 1'b0;
      mem_event_lost <= '0;
    end else begin
      event_push     <= event_found;
      mem_event_lost <= event_found ? bad_words - 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    event_in <= event_next;
  end

  rbd_fifo #(
      .T    (rbd_mem_event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_push),
      .in_ready (event_ready),
      .in_data  (event_in),
      .out_valid(mem_event_valid),
      .out_ready(mem_event_ready),
      .out_data (mem_event),
      .level    (event_level)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(mem_event_lost) < PLAN_WORDS && (mem_event_lost == '0 || event_push));
  assert property (@(posedge clk) disable iff (!rst_n) !(check_walk && check_scrub));
  assert property (@(posedge clk) disable iff (!rst_n) check_scrub |-> scrub_state == SCRUB_WAIT);
  assert property (@(posedge clk) disable iff (!rst_n) event_level <= ($clog2(
      EVENT_DEPTH + 1
  ))'(unsigned'(EVENT_DEPTH)));
  assert property (@(posedge clk) disable iff (!rst_n) bank_count[0] <= COUNT_W'(unsigned'(ENTRIES)));
  assert property (@(posedge clk) disable iff (!rst_n) bank_count[1] <= COUNT_W'(unsigned'(ENTRIES)));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(apb_write && apb_addr[ADDR_W-1] == active_bank));
  assert property (@(posedge clk) disable iff (!rst_n) !(flush_done && !flushing));

  // A request in the clock of the exchange stays pending for the next pulse
  assert property (@(posedge clk) disable iff (!rst_n) swap_done |-> !swap_pending || $past(
      swap_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_write && swap_pending));

  // Ports closed during the sweep, one register request in flight
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done || !(plan_req_ready || walk_req_ready));
  assert property (@(posedge clk) disable iff (!rst_n) !(read_pending && plan_req_ready));
  assert property (@(posedge clk) disable iff (!rst_n) walk_rsp_valid == $past(check_walk));
`endif

endmodule
