// ============================================================================
// rbd_llr_pool.sv : banked LLR regions with SECDED and scrubbing
// ============================================================================

module rbd_llr_pool
  import rbd_pkg::*;
  import rbd_decode_pkg::*;
#(
    parameter rbd_cfg_t CFG            = RBD_CFG_DEFAULT,
    parameter type      chunk_req_t    = rbd_decode_pkg::rbd_chunk_req_t,
    parameter type      chunk_rsp_t    = rbd_decode_pkg::rbd_chunk_rsp_t,
    parameter type      load_req_t     = rbd_pkg::rbd_llr_load_req_t,
    parameter type      load_rsp_t     = rbd_pkg::rbd_llr_load_rsp_t,
    parameter type      mem_event_t    = rbd_pkg::rbd_mem_event_t,
    parameter type      region_event_t = rbd_pkg::rbd_region_event_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  rbd_ctrl_t                      ctrl,
    input  logic                           region_event_valid,
    input  region_event_t                  region_event,
    input  logic                           chunk_req_valid,
    output logic                           chunk_req_ready,
    input  chunk_req_t                     chunk_req,
    output logic                           chunk_rsp_valid,
    output chunk_rsp_t                     chunk_rsp,
    input  logic                           load_req_valid,
    output logic                           load_req_ready,
    input  load_req_t                      load_req,
    output logic                           load_rsp_valid,
    output load_rsp_t                      load_rsp,
    output logic                           mem_event_valid,
    input  logic                           mem_event_ready,
    output mem_event_t                     mem_event,
    output logic          [LLR_LOST_W-1:0] mem_event_lost,
    output logic                           sweep_done
);

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int BANKS = LOAD_LLRS / CHUNK_LLRS;
  localparam int BANK_W = $clog2(BANKS);
  localparam int REGIONS = int'(CFG.LLR_REGIONS);
  localparam int REGION_W = $clog2(REGIONS);
  localparam int ROWS = int'(CFG.LLR_REGION) / LOAD_LLRS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int DEPTH = REGIONS * ROWS;
  localparam int ADDR_W = REGION_W + ROW_W;
  localparam int CHECK_W = $clog2(CHUNK_W + $clog2(CHUNK_W) + 1) + 1;
  localparam int CODE_W = CHUNK_W + CHECK_W;
  localparam int EVENT_FIFO_DEPTH = 4;

  localparam int RAM_LATENCY = ram_read_latency(CODE_W, DEPTH);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  // The readers count on the answer in POOL_LATENCY clocks
  if (RAM_LATENCY + 1 != POOL_LATENCY) begin : g_latency_error
    $error("rbd_llr_pool: read latency differs from POOL_LATENCY");
  end
  localparam int EVENT_LEVEL_W = $clog2(EVENT_FIFO_DEPTH + 1);
  localparam logic [EVENT_LEVEL_W-1:0] EVENT_LEVEL_MAX = EVENT_LEVEL_W'(EVENT_FIFO_DEPTH);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [CHUNK_W-1:0] chunk_bits_t;

  // ==========================================================================
  // Owner table
  // ==========================================================================

  logic     [REGIONS-1:0] owner_valid;
  rbd_tag_t               owner_tag   [REGIONS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid <= '0;
    end else if (region_event_valid && region_event.region.pool == POOL_LLR) begin
      owner_valid[region_event.region.region[REGION_W-1:0]] <= region_event.grant;
    end
  end

  always_ff @(posedge clk) begin
    if (region_event_valid && region_event.region.pool == POOL_LLR && region_event.grant) begin
      owner_tag[region_event.region.region[REGION_W-1:0]] <= region_event.region.tag;
    end
  end

  logic load_owner_ok;
  logic chunk_owner_ok;

  assign load_owner_ok = owner_valid[load_req.region[REGION_W-1:0]] &&
      owner_tag[load_req.region[REGION_W-1:0]] == load_req.tag;
  assign chunk_owner_ok = owner_valid[chunk_req.region[REGION_W-1:0]] &&
      owner_tag[chunk_req.region[REGION_W-1:0]] == chunk_req.tag;

  // ==========================================================================
  // Sweep after reset
  // ==========================================================================

  logic  sweeping;
  addr_t sweep_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping   <= 1'b1;
      sweep_addr <= '0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == LAST_ADDR) sweeping <= 1'b0;
    end
  end

  assign sweep_done = !sweeping;

  // ==========================================================================
  // Port arbitration
  // ==========================================================================

  // The loader takes every bank, so any load request holds the dematcher
  logic               load_fire;
  logic               chunk_fire;
  logic  [BANK_W-1:0] chunk_bank;
  addr_t              load_addr;
  addr_t              chunk_addr;
  code_t              chunk_code;

  assign load_req_ready  = !sweeping;
  assign chunk_req_ready = !sweeping && !load_req_valid;
  assign load_fire       = load_req_valid && load_req_ready;
  assign chunk_fire      = chunk_req_valid && chunk_req_ready;
  assign chunk_bank      = chunk_req.chunk[BANK_W-1:0];
  assign load_addr       = {load_req.region[REGION_W-1:0], load_req.row[ROW_W-1:0]};
  assign chunk_addr      = {chunk_req.region[REGION_W-1:0], chunk_req.chunk[BANK_W+:ROW_W]};

  rbd_secded_enc #(
      .DATA_W(CHUNK_W)
  ) u_chunk_enc (
      .data(chunk_bits_t'(chunk_req.data)),
      .code(chunk_code)
  );

  // ==========================================================================
  // Access details along the pipeline
  // ==========================================================================

  logic     [RAM_LATENCY-1:0]             access_load_valid;
  logic     [RAM_LATENCY-1:0]             access_chunk_valid;
  rbd_tag_t [RAM_LATENCY-1:0]             access_tag;
  logic     [RAM_LATENCY-1:0]             access_ok;
  logic     [RAM_LATENCY-1:0]             access_write;
  logic     [RAM_LATENCY-1:0][BANK_W-1:0] access_bank;
  addr_t    [RAM_LATENCY-1:0]             access_addr;
  logic                                   check_load_valid;
  logic                                   check_chunk_valid;
  logic                                   check_load_ok;
  logic                                   check_chunk_ok;
  logic                                   check_uncorrectable;
  logic     [      BANKS-1:0]             check_double;
  logic     [    CHUNK_W-1:0]             check_data     [BANKS];
  rbd_tag_t                               stage2_load_tag;
  logic                                   stage2_load_ok;
  logic                                   stage2_chunk_valid;
  rbd_tag_t                               stage2_chunk_tag;
  logic                                   stage2_chunk_ok;
  logic     [     BANK_W-1:0]             stage2_chunk_bank;
  logic                                   stage2_load_valid;
  addr_t                                  stage2_access_addr;

  // ==========================================================================
  // Banks
  // ==========================================================================

  typedef enum logic [1:0] {
    READ_NONE  = 2'd0,
    READ_LOAD  = 2'd1,
    READ_CHUNK = 2'd2,
    READ_SCRUB = 2'd3
  } read_kind_e;

  read_kind_e               read_kind      [BANKS][RAM_LATENCY];
  addr_t                    read_addr      [BANKS][RAM_LATENCY];
  logic                     read_hit       [BANKS][RAM_LATENCY];
  read_kind_e               stage2_kind    [BANKS];
  addr_t                    stage2_addr    [BANKS];
  logic                     stage2_hit     [BANKS];
  logic       [CHUNK_W-1:0] stage2_data    [BANKS];
  logic       [CHECK_W-1:0] stage2_syndrome[BANKS];
  logic                     stage2_single  [BANKS];
  logic                     stage2_double  [BANKS];
  logic                     writeback_valid[BANKS];
  addr_t                    writeback_addr [BANKS];
  code_t                    writeback_code [BANKS];
  addr_t                    scrub_addr     [BANKS];
  logic                     bank_write     [BANKS];
  addr_t                    bank_write_addr[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank

    logic                ram_en;
    logic                ram_we;
    addr_t               ram_addr;
    code_t               ram_wdata;
    code_t               ram_rdata;
    logic                chunk_here;
    logic                busy;
    logic                scrub_read;
    logic                scrub_write;
    logic                scrub_idle;
    logic                scrub_in_flight;
    read_kind_e          check_kind;
    addr_t               check_addr;
    logic  [CHUNK_W-1:0] decoded;
    logic  [CHECK_W-1:0] syndrome;
    logic                single_error;
    logic                double_error;
    code_t               corrected_code;

    localparam logic [BANK_W-1:0] BANK_INDEX = BANK_W'(bank);

    assign chunk_here = chunk_fire && chunk_bank == BANK_INDEX;
    assign busy = sweeping || load_fire || chunk_here;
    assign scrub_write = !busy && writeback_valid[bank];
    always_comb begin
      scrub_in_flight = stage2_kind[bank] == READ_SCRUB;
      for (int stage = 0; stage < RAM_LATENCY; stage++) begin
        scrub_in_flight |= read_kind[bank][stage] == READ_SCRUB;
      end
    end

    assign scrub_idle = !scrub_in_flight && !writeback_valid[bank];
    assign scrub_read = !busy && ctrl.scrub_enable && scrub_idle;

    // Bank port
    always_comb begin
      ram_en    = 1'b0;
      ram_we    = 1'b0;
      ram_addr  = scrub_addr[bank];
      ram_wdata = '0;
      if (sweeping) begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = sweep_addr;
      end else if (load_fire) begin
        ram_en   = 1'b1;
        ram_addr = load_addr;
      end else if (chunk_here) begin
        ram_en    = !chunk_req.write || chunk_owner_ok;
        ram_we    = chunk_req.write;
        ram_addr  = chunk_addr;
        ram_wdata = chunk_code;
      end else if (scrub_write) begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = writeback_addr[bank];
        ram_wdata = writeback_code[bank];
      end else if (scrub_read) begin
        ram_en = 1'b1;
      end
    end

    assign bank_write[bank]      = chunk_here && chunk_req.write && chunk_owner_ok;
    assign bank_write_addr[bank] = chunk_addr;

    rbd_ram_1p #(
        .WIDTH(CODE_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata)
    );

    // Read details travel beside the RAM, the word is decoded in the clock it
    // leaves the wrapper, and the result is registered. A write that lands
    // on the word while its read is in flight is noted for the scrubber.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int stage = 0; stage < RAM_LATENCY; stage++) read_kind[bank][stage] <= READ_NONE;
        stage2_kind[bank] <= READ_NONE;
      end else begin
        if (load_fire) read_kind[bank][0] <= READ_LOAD;
        else if (chunk_here && !chunk_req.write) read_kind[bank][0] <= READ_CHUNK;
        else if (scrub_read) read_kind[bank][0] <= READ_SCRUB;
        else read_kind[bank][0] <= READ_NONE;
        for (int stage = 1; stage < RAM_LATENCY; stage++) begin
          read_kind[bank][stage] <= read_kind[bank][stage-1];
        end
        stage2_kind[bank] <= check_kind;
      end
    end

    always_ff @(posedge clk) begin
      read_addr[bank][0] <= ram_addr;
      read_hit[bank][0]  <= 1'b0;
      for (int stage = 1; stage < RAM_LATENCY; stage++) begin
        read_addr[bank][stage] <= read_addr[bank][stage-1];
        read_hit[bank][stage]  <= read_hit[bank][stage-1] ||
            (bank_write[bank] && bank_write_addr[bank] == read_addr[bank][stage-1]);
      end
    end

    assign check_kind = read_kind[bank][RAM_LATENCY-1];
    assign check_addr = read_addr[bank][RAM_LATENCY-1];
    assign check_data[bank] = decoded;
    assign check_double[bank] = double_error;

    rbd_secded_dec #(
        .DATA_W(CHUNK_W)
    ) u_dec (
        .code        (ram_rdata),
        .data        (decoded),
        .syndrome    (syndrome),
        .single_error(single_error),
        .double_error(double_error)
    );

    // A blocked access returns zeros
    always_ff @(posedge clk) begin
      stage2_addr[bank]     <= check_addr;
      stage2_hit[bank]      <= read_hit[bank][RAM_LATENCY-1] ||
          (bank_write[bank] && bank_write_addr[bank] == check_addr);
      stage2_data[bank]     <= (check_kind == READ_LOAD && !check_load_ok) ||
          (check_kind == READ_CHUNK && !check_chunk_ok) ? '0 : decoded;
      stage2_syndrome[bank] <= syndrome;
      stage2_single[bank]   <= single_error && check_kind != READ_NONE;
      stage2_double[bank]   <= double_error && check_kind != READ_NONE;
    end

    // Scrub write-back
    rbd_secded_enc #(
        .DATA_W(CHUNK_W)
    ) u_scrub_enc (
        .data(stage2_data[bank]),
        .code(corrected_code)
    );

    // A dematcher write that lands on the word after the scrub read cancels
    // the write-back, because the word then holds newer data.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writeback_valid[bank] <= 1'b0;
        scrub_addr[bank]      <= '0;
      end else begin
        if (scrub_read && !scrub_write) scrub_addr[bank] <= scrub_addr[bank] + 1'b1;
        if (stage2_kind[bank] == READ_SCRUB && stage2_single[bank] && !stage2_hit[bank] &&
            !(bank_write[bank] && bank_write_addr[bank] == stage2_addr[bank])) begin
          writeback_valid[bank] <= 1'b1;
        end else if (scrub_write) begin
          writeback_valid[bank] <= 1'b0;
        end else if (bank_write[bank] && bank_write_addr[bank] == writeback_addr[bank]) begin
          writeback_valid[bank] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage2_kind[bank] == READ_SCRUB && stage2_single[bank]) begin
        writeback_addr[bank] <= stage2_addr[bank];
        writeback_code[bank] <= corrected_code;
      end
    end

  end

  // ==========================================================================
  // Access pipeline
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_load_valid  <= '0;
      access_chunk_valid <= '0;
      stage2_load_valid  <= 1'b0;
      stage2_chunk_valid <= 1'b0;
    end else begin
      access_load_valid[0]  <= load_fire;
      access_chunk_valid[0] <= chunk_fire;
      for (int stage = 1; stage < RAM_LATENCY; stage++) begin
        access_load_valid[stage]  <= access_load_valid[stage-1];
        access_chunk_valid[stage] <= access_chunk_valid[stage-1];
      end
      stage2_load_valid  <= check_load_valid;
      stage2_chunk_valid <= check_chunk_valid;
    end
  end

  always_ff @(posedge clk) begin
    access_tag[0]   <= load_fire ? load_req.tag : chunk_req.tag;
    access_ok[0]    <= load_fire ? load_owner_ok : chunk_owner_ok;
    access_write[0] <= chunk_req.write;
    access_bank[0]  <= chunk_bank;
    access_addr[0]  <= load_fire ? load_addr : chunk_addr;
    for (int stage = 1; stage < RAM_LATENCY; stage++) begin
      access_tag[stage]   <= access_tag[stage-1];
      access_ok[stage]    <= access_ok[stage-1];
      access_write[stage] <= access_write[stage-1];
      access_bank[stage]  <= access_bank[stage-1];
      access_addr[stage]  <= access_addr[stage-1];
    end
    stage2_load_tag    <= access_tag[RAM_LATENCY-1];
    stage2_load_ok     <= check_load_ok;
    stage2_chunk_tag   <= access_tag[RAM_LATENCY-1];
    stage2_chunk_ok    <= check_chunk_ok;
    stage2_chunk_bank  <= access_bank[RAM_LATENCY-1];
    stage2_access_addr <= access_addr[RAM_LATENCY-1];
  end

  assign check_load_valid  = access_load_valid[RAM_LATENCY-1];
  assign check_chunk_valid = access_chunk_valid[RAM_LATENCY-1];
  assign check_load_ok     = access_ok[RAM_LATENCY-1];
  assign check_chunk_ok    = access_ok[RAM_LATENCY-1];

  // ==========================================================================
  // Responses
  // ==========================================================================

  // Both responses leave from registers: the load takes the banks' result
  // registers, and the chunk its own word, chosen before the register
  assign check_uncorrectable = check_double != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_rsp_valid  <= 1'b0;
      chunk_rsp_valid <= 1'b0;
    end else begin
      load_rsp_valid  <= check_load_valid;
      chunk_rsp_valid <= check_chunk_valid;
    end
  end

  always_ff @(posedge clk) begin
    load_rsp.tag    <= access_tag[RAM_LATENCY-1];
    load_rsp.error  <= !check_load_ok || check_uncorrectable;
    chunk_rsp.tag   <= access_tag[RAM_LATENCY-1];
    chunk_rsp.write <= access_write[RAM_LATENCY-1];
    chunk_rsp.error <= !check_chunk_ok ||
        (!access_write[RAM_LATENCY-1] && check_double[access_bank[RAM_LATENCY-1]]);
    chunk_rsp.data  <= rbd_chunk_t'(check_chunk_ok && !access_write[RAM_LATENCY-1] ?
        check_data[access_bank[RAM_LATENCY-1]] : '0);
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      load_rsp.llr[bank*CHUNK_LLRS+:CHUNK_LLRS] = rbd_chunk_t'(stage2_data[bank]);
    end
  end

  // ==========================================================================
  // Memory events
  // ==========================================================================

  // One event per clock enters the queue. Each bank and the ownership check
  // hold their own event until the queue takes it, so events raised in the
  // same clock are all logged. An event from a source whose register is
  // still full is dropped and counted on mem_event_lost.
  localparam int SOURCES = BANKS + 1;
  localparam int SOURCE_W = $clog2(SOURCES);
  localparam int ACCESS_SOURCE = BANKS;

  logic       [      SOURCES-1:0] source_valid;
  mem_event_t [      SOURCES-1:0] source_event;
  logic       [      SOURCES-1:0] held_valid;
  mem_event_t [      SOURCES-1:0] held_event;
  logic       [      SOURCES-1:0] held_grant;
  logic       [     SOURCE_W-1:0] held_pick;
  logic                           held_take;
  logic                           event_ready;
  logic       [EVENT_LEVEL_W-1:0] event_level;
  logic       [      SOURCES-1:0] source_blocked;
  logic       [   LLR_LOST_W-1:0] lost_count;

  always_comb begin
    source_valid = '0;
    source_event = '0;

    for (int bank = 0; bank < BANKS; bank++) begin
      source_valid[bank]               = stage2_single[bank] || stage2_double[bank];
      source_event[bank].mem           = MEM_LLR;
      source_event[bank].uncorrectable = stage2_double[bank];
      source_event[bank].address       = 16'({stage2_addr[bank], BANK_W'(unsigned'(bank))});
      source_event[bank].syndrome      = 8'(stage2_syndrome[bank]);
      source_event[bank].tag           = owner_tag[stage2_addr[bank][ROW_W+:REGION_W]];
    end

    source_event[ACCESS_SOURCE].mem           = MEM_LLR;
    source_event[ACCESS_SOURCE].uncorrectable = 1'b1;
    if (stage2_chunk_valid && !stage2_chunk_ok) begin
      source_valid[ACCESS_SOURCE]         = 1'b1;
      source_event[ACCESS_SOURCE].address = 16'({stage2_access_addr, stage2_chunk_bank});
      source_event[ACCESS_SOURCE].tag     = stage2_chunk_tag;
    end
    if (stage2_load_valid && !stage2_load_ok) begin
      source_valid[ACCESS_SOURCE]         = 1'b1;
      source_event[ACCESS_SOURCE].address = 16'({stage2_access_addr, BANK_W'(0)});
      source_event[ACCESS_SOURCE].tag     = stage2_load_tag;
    end
  end

  assign held_take = |held_valid && event_ready;

  rbd_rr_arbiter #(
      .N(SOURCES)
  ) u_event_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (held_valid),
      .advance    (held_take),
      .grant      (held_grant),
      .grant_index(held_pick)
  );

  // Lost events
  always_comb begin
    lost_count = '0;
    for (int source = 0; source < SOURCES; source++) begin
      source_blocked[source] = source_valid[source] && held_valid[source] &&
          !(held_take && held_grant[source]);
      lost_count += LLR_LOST_W'(source_blocked[source]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid     <= '0;
      held_event     <= '0;
      mem_event_lost <= '0;
    end else begin
      mem_event_lost <= lost_count;
      if (held_take) held_valid[held_pick] <= 1'b0;
      for (int source = 0; source < SOURCES; source++) begin
        if (source_valid[source] &&
            (!held_valid[source] || (held_take && held_grant[source]))) begin
          held_valid[source] <= 1'b1;
          held_event[source] <= source_event[source];
        end
      end
    end
  end

  rbd_fifo #(
      .T    (mem_event_t),
      .DEPTH(EVENT_FIFO_DEPTH)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (held_take),
      .in_ready (event_ready),
      .in_data  (held_event[held_pick]),
      .out_valid(mem_event_valid),
      .out_ready(mem_event_ready),
      .out_data (mem_event),
      .level    (event_level)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) sweeping |-> !load_fire && !chunk_fire);
  assert property (@(posedge clk) disable iff (!rst_n) load_fire |-> !chunk_fire);
  assert property (@(posedge clk) disable iff (!rst_n) load_fire |-> ##POOL_LATENCY load_rsp_valid);
  assert property (@(posedge clk) disable iff (!rst_n) chunk_fire |-> ##POOL_LATENCY chunk_rsp_valid);
  assert property (@(posedge clk) disable iff (!rst_n) !(load_rsp_valid && chunk_rsp_valid));
  assert property (@(posedge clk) disable iff (!rst_n) $fell(sweeping) |-> sweep_addr == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !sweeping |=> !sweeping);
  assert property (@(posedge clk) disable iff (!rst_n) event_level <= EVENT_LEVEL_MAX);
  assert property (@(posedge clk) disable iff (!rst_n) held_take |-> held_grant[held_pick]);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(mem_event_lost) <= unsigned'(SOURCES));
`endif

endmodule
