// ============================================================================
// rbd_symbuf.sv : symbol buffer with SECDED, ownership and scrubbing
// ============================================================================

module rbd_symbuf
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG   = RBD_CFG_DEFAULT,
    parameter type      wr_t  = rbd_pkg::rbd_symbuf_wr_t,
    parameter type      rd_t  = rbd_pkg::rbd_symbuf_rd_t,
    parameter type      rsp_t = rbd_pkg::rbd_symbuf_rsp_t
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  rbd_ctrl_t               ctrl,
    input  logic                    symbuf_wr_valid,
    output logic                    symbuf_wr_ready,
    input  wr_t                     symbuf_wr,
    input  logic                    symbuf_rd_valid,
    output logic                    symbuf_rd_ready,
    input  rd_t                     symbuf_rd,
    output logic                    symbuf_rsp_valid,
    output rsp_t                    symbuf_rsp,
    input  logic                    region_event_valid,
    input  rbd_region_event_t       region_event,
    input  logic                    kill_valid,
    input  rbd_kill_t               kill,
    output logic                    claim_valid,
    input  logic                    claim_ready,
    output rbd_claim_t              claim,
    output logic                    mem_event_valid,
    input  logic                    mem_event_ready,
    output rbd_mem_event_t          mem_event,
    output logic              [1:0] mem_event_lost,
    output logic                    sweep_done
);

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int REGIONS = int'(CFG.SYMBUF_REGIONS);
  localparam int REGION_W = $clog2(REGIONS);
  localparam int SLOT_BITS = $clog2(CFG.SYMBUF_SYMBOLS);
  localparam int ADDR_W = REGION_W + SLOT_BITS;
  localparam int DEPTH = REGIONS * int'(CFG.SYMBUF_SYMBOLS);
  localparam int DATA_W = IQ_W;
  localparam int CHECK_W = $clog2(DATA_W + $clog2(DATA_W) + 1) + 1;
  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int EVENT_DEPTH = 2;
  localparam int CLAIM_DEPTH = 4;

  // Ownership violations are logged with this syndrome, which no code word
  // of this width can produce
  localparam logic [7:0] OWNER_SYNDROME = 8'hFF;

  typedef logic [ADDR_W-1:0] addr_t;

  // ==========================================================================
  // Owner table
  // ==========================================================================

  logic     [REGIONS-1:0] owner_valid;
  rbd_tag_t               owner_tag   [REGIONS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_valid <= '0;
    end else if (region_event_valid && region_event.region.pool == POOL_SYMBOL) begin
      owner_valid[region_event.region.region] <= region_event.grant;
    end
  end

  always_ff @(posedge clk) begin
    if (region_event_valid && region_event.region.pool == POOL_SYMBOL && region_event.grant) begin
      owner_tag[region_event.region.region] <= region_event.region.tag;
    end
  end

  function automatic logic is_owner(logic [REGION_W-1:0] region, rbd_tag_t tag);
    return owner_valid[region] && owner_tag[region] == tag;
  endfunction

  // ==========================================================================
  // Sweep after reset
  // ==========================================================================

  addr_t sweep_addr;
  logic  sweeping;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr <= '0;
      sweeping   <= 1'b1;
      sweep_done <= 1'b0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == addr_t'(DEPTH - 1)) begin
        sweeping   <= 1'b0;
        sweep_done <= 1'b1;
      end
    end
  end

  assign symbuf_wr_ready = !sweeping;
  assign symbuf_rd_ready = !sweeping;

  // ==========================================================================
  // Functional access
  // ==========================================================================

  logic                 wr_fire;
  logic                 rd_fire;
  logic  [REGION_W-1:0] wr_region;
  logic  [REGION_W-1:0] rd_region;
  addr_t                wr_addr;
  addr_t                rd_addr;
  logic                 wr_allowed;
  logic                 rd_allowed;
  logic  [  CODE_W-1:0] write_code;

  assign wr_fire    = symbuf_wr_valid && symbuf_wr_ready;
  assign rd_fire    = symbuf_rd_valid && symbuf_rd_ready;
  assign wr_region  = symbuf_wr.region;
  assign rd_region  = symbuf_rd.region;
  assign wr_addr    = {wr_region, SLOT_BITS'(symbuf_wr.index)};
  assign rd_addr    = {rd_region, SLOT_BITS'(symbuf_rd.index)};
  assign wr_allowed = is_owner(wr_region, symbuf_wr.tag);
  assign rd_allowed = is_owner(rd_region, symbuf_rd.tag);

  rbd_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data(symbuf_wr.data),
      .code(write_code)
  );

  // ==========================================================================
  // Scrubber
  // ==========================================================================

  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_READ,
    SCRUB_WRITE
  } scrub_state_e;

  scrub_state_e              scrub_state;
  addr_t                     scrub_addr;
  logic         [CODE_W-1:0] scrub_code;
  logic                      scrub_hit;
  logic                      scrub_issue;
  logic                      scrub_check;
  logic                      scrub_write;
  logic                      check_single;
  logic                      check_double;
  logic         [CODE_W-1:0] check_code;

  assign scrub_issue = scrub_state == SCRUB_IDLE && ctrl.scrub_enable && !sweeping && !rd_fire;
  assign scrub_write = scrub_state == SCRUB_WRITE && !scrub_hit && !wr_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_state <= SCRUB_IDLE;
      scrub_addr  <= '0;
      scrub_hit   <= 1'b0;
    end else begin
      case (scrub_state)
        SCRUB_IDLE: begin
          scrub_hit <= 1'b0;
          if (scrub_issue) scrub_state <= SCRUB_READ;
        end
        SCRUB_READ: begin
          if (scrub_check && check_single) begin
            scrub_state <= SCRUB_WRITE;
          end else if (scrub_check) begin
            scrub_state <= SCRUB_IDLE;
            scrub_addr  <= scrub_addr + 1'b1;
          end
        end
        SCRUB_WRITE: begin
          if (scrub_hit || !wr_fire) begin
            scrub_state <= SCRUB_IDLE;
            scrub_addr  <= scrub_addr + 1'b1;
          end
        end
        default: scrub_state <= SCRUB_IDLE;
      endcase

      // A functional write after the scrub read makes the corrected copy stale
      if ((scrub_issue || scrub_state != SCRUB_IDLE) && wr_fire && wr_allowed && wr_addr == scrub_addr) begin
        scrub_hit <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_check) scrub_code <= check_code;
  end

  // ==========================================================================
  // RAM
  // ==========================================================================

  logic               ram_wr_en;
  addr_t              ram_wr_addr;
  logic  [CODE_W-1:0] ram_wr_data;
  logic               ram_rd_en;
  addr_t              ram_rd_addr;
  logic  [CODE_W-1:0] ram_rd_data;

  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = wr_addr;
    ram_wr_data = write_code;
    if (sweeping) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = sweep_addr;
      ram_wr_data = '0;
    end else if (wr_fire) begin
      ram_wr_en = wr_allowed;
    end else if (scrub_write) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = scrub_addr;
      ram_wr_data = scrub_code;
    end
  end

  assign ram_rd_en   = rd_fire || scrub_issue;
  assign ram_rd_addr = rd_fire ? rd_addr : scrub_addr;

  rbd_ram_2p #(
      .WIDTH       (CODE_W),
      .DEPTH       (DEPTH),
      .SIZE_LATENCY(1'b1)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // ==========================================================================
  // Read check
  // ==========================================================================

  // Read details travel beside the RAM, and the word is decoded in the clock
  // it leaves the wrapper. A kill in any clock of the read drops its
  // response, and a kill at the request drops its events too.
  localparam int RAM_LATENCY = ram_read_latency(CODE_W, DEPTH);

  logic     [RAM_LATENCY-1:0]             stage_valid;
  logic     [RAM_LATENCY-1:0]             stage_live;
  logic     [RAM_LATENCY-1:0]             stage_scrub;
  logic     [RAM_LATENCY-1:0]             stage_allowed;
  rbd_tag_t [RAM_LATENCY-1:0]             stage_tag;
  addr_t    [RAM_LATENCY-1:0]             stage_addr;
  logic                                   check_valid;
  logic                                   check_live;
  logic                                   check_allowed;
  rbd_tag_t                               check_tag;
  addr_t                                  check_addr;
  logic     [     DATA_W-1:0]             check_data;
  logic     [    CHECK_W-1:0]             check_syndrome;
  logic                                   check_owned;
  rbd_tag_t                               check_owner;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_live  <= '0;
      stage_scrub <= '0;
    end else begin
      stage_valid[0] <= rd_fire && !(kill_valid && kill.tag == symbuf_rd.tag);
      stage_live[0]  <= rd_fire && !(kill_valid && kill.tag == symbuf_rd.tag);
      stage_scrub[0] <= scrub_issue;
      for (int stage = 1; stage < RAM_LATENCY; stage++) begin
        stage_valid[stage] <= stage_valid[stage-1];
        stage_live[stage]  <= stage_live[stage-1] && !(kill_valid && kill.tag == stage_tag[stage-1]);
        stage_scrub[stage] <= stage_scrub[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_allowed[0] <= rd_allowed;
    stage_tag[0]     <= symbuf_rd.tag;
    stage_addr[0]    <= ram_rd_addr;
    for (int stage = 1; stage < RAM_LATENCY; stage++) begin
      stage_allowed[stage] <= stage_allowed[stage-1];
      stage_tag[stage]     <= stage_tag[stage-1];
      stage_addr[stage]    <= stage_addr[stage-1];
    end
  end

  assign check_valid   = stage_valid[RAM_LATENCY-1];
  assign check_live    = stage_live[RAM_LATENCY-1];
  assign scrub_check   = stage_scrub[RAM_LATENCY-1];
  assign check_allowed = stage_allowed[RAM_LATENCY-1];
  assign check_tag     = stage_tag[RAM_LATENCY-1];
  assign check_addr    = stage_addr[RAM_LATENCY-1];

  rbd_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .code        (ram_rd_data),
      .data        (check_data),
      .syndrome    (check_syndrome),
      .single_error(check_single),
      .double_error(check_double)
  );

  assign check_code  = {ram_rd_data[CODE_W-1:DATA_W], check_data};
  assign check_owned = owner_valid[check_addr[ADDR_W-1:SLOT_BITS]];
  assign check_owner = owner_tag[check_addr[ADDR_W-1:SLOT_BITS]];

  // ==========================================================================
  // Read response
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbuf_rsp_valid <= 1'b0;
    end else begin
      symbuf_rsp_valid <= check_live && !(kill_valid && kill.tag == check_tag);
    end
  end

  always_ff @(posedge clk) begin
    symbuf_rsp       <= '0;
    symbuf_rsp.tag   <= check_tag;
    symbuf_rsp.data  <= check_data;
    symbuf_rsp.error <= !check_allowed || check_double;
  end

  // ==========================================================================
  // Error events and claims
  // ==========================================================================

  logic                                       read_event_found;
  logic                                       read_event_valid;
  logic                                       read_event_ready;
  rbd_mem_event_t                             read_event_next;
  rbd_mem_event_t                             read_event;
  logic                                       write_event_valid;
  logic                                       write_event_ready;
  rbd_mem_event_t                             write_event;
  logic                                       read_out_valid;
  logic                                       read_out_ready;
  rbd_mem_event_t                             read_out;
  logic                                       write_out_valid;
  logic                                       write_out_ready;
  rbd_mem_event_t                             write_out;
  logic                                       claim_found;
  logic                                       claim_in_valid;
  logic                                       claim_in_ready;
  rbd_claim_t                                 claim_next;
  rbd_claim_t                                 claim_in;
  logic           [$clog2(EVENT_DEPTH+1)-1:0] unused_read_level;
  logic           [$clog2(EVENT_DEPTH+1)-1:0] unused_write_level;
  logic           [$clog2(CLAIM_DEPTH+1)-1:0] unused_claim_level;
  logic                                       unused_ctrl;
  logic                                       functional_check;

  assign unused_ctrl      = ^ctrl;
  assign functional_check = check_valid && check_allowed;

  // Events are dropped while their queue is full, so a burst of errors
  // never stalls the memory ports
  always_comb begin
    read_event_next               = '0;
    read_event_next.mem           = MEM_SYMBUF;
    read_event_next.address       = 16'(check_addr);
    read_event_next.syndrome      = 8'(check_syndrome);
    read_event_next.uncorrectable = check_double;
    read_event_next.tag           = scrub_check ? check_owner : check_tag;
    if (check_valid && !check_allowed) begin
      read_event_next.uncorrectable = 1'b1;
      read_event_next.syndrome      = OWNER_SYNDROME;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_event_found <= 1'b0;
      claim_found      <= 1'b0;
    end else begin
      read_event_found <= ((functional_check || scrub_check) && (check_single || check_double))
          || (check_valid && !check_allowed);
      claim_found <= check_double && (functional_check || (scrub_check && check_owned));
    end
  end

  always_ff @(posedge clk) begin
    read_event <= read_event_next;
    claim_in   <= claim_next;
  end

  assign read_event_valid = read_event_ready && read_event_found;

  always_comb begin
    write_event               = '0;
    write_event.mem           = MEM_SYMBUF;
    write_event.address       = 16'(wr_addr);
    write_event.syndrome      = OWNER_SYNDROME;
    write_event.uncorrectable = 1'b1;
    write_event.tag           = symbuf_wr.tag;
  end

  assign write_event_valid = write_event_ready && wr_fire && !wr_allowed;

  // Dropped events, counted for the error log
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_event_lost <= '0;
    end else begin
      mem_event_lost <= 2'(read_event_found && !read_event_ready)
          + 2'(wr_fire && !wr_allowed && !write_event_ready);
    end
  end

  always_comb begin
    claim_next         = '0;
    claim_next.tag     = scrub_check ? check_owner : check_tag;
    claim_next.outcome = OUT_MEM_ERROR;
    claim_next.reason  = RSN_SYMBUF_ECC;
  end

  assign claim_in_valid = claim_in_ready && claim_found;

  rbd_fifo #(
      .T    (rbd_mem_event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_read_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_event_valid),
      .in_ready (read_event_ready),
      .in_data  (read_event),
      .out_valid(read_out_valid),
      .out_ready(read_out_ready),
      .out_data (read_out),
      .level    (unused_read_level)
  );

  rbd_fifo #(
      .T    (rbd_mem_event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_write_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_event_valid),
      .in_ready (write_event_ready),
      .in_data  (write_event),
      .out_valid(write_out_valid),
      .out_ready(write_out_ready),
      .out_data (write_out),
      .level    (unused_write_level)
  );

  assign mem_event_valid = read_out_valid || write_out_valid;
  assign mem_event       = read_out_valid ? read_out : write_out;
  assign read_out_ready  = mem_event_ready;
  assign write_out_ready = mem_event_ready && !read_out_valid;

  rbd_fifo #(
      .T    (rbd_claim_t),
      .DEPTH(CLAIM_DEPTH)
  ) u_claims (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (claim_in_valid),
      .in_ready (claim_in_ready),
      .in_data  (claim_in),
      .out_valid(claim_valid),
      .out_ready(claim_ready),
      .out_data (claim),
      .level    (unused_claim_level)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_access_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweeping |-> !wr_fire && !rd_fire);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_fire && scrub_issue));
  a_scrub_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_write |-> !wr_fire && !sweeping);
  a_scrub_check_alone :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_check |-> !check_valid);
  a_scrub_check_state :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_check |-> scrub_state == SCRUB_READ);
  a_response_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) symbuf_rsp_valid |-> $past(check_valid));
`endif

endmodule
