// ============================================================================
// rbd_apb_regs.sv : APB4 register file, interrupts and error log
// ============================================================================

module rbd_apb_regs
  import rbd_pkg::*;
#(
    parameter  rbd_cfg_t CFG           = RBD_CFG_DEFAULT,
    parameter  int       MEM_PORTS     = NUM_MEM_PORTS,
    parameter  type      ctrl_t        = rbd_pkg::rbd_ctrl_t,
    parameter  type      plan_req_t    = rbd_pkg::rbd_plan_req_t,
    parameter  type      plan_rsp_t    = rbd_pkg::rbd_plan_rsp_t,
    parameter  type      mem_event_t   = rbd_pkg::rbd_mem_event_t,
    localparam int       LEVEL_W       = $clog2(CFG.STATUS_DEPTH + 1),
    localparam int       STATS_INDEX_W = CARRIER_W + $bits(rbd_outcome_e)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           sweep_done,
    input  logic       [             15:0] paddr,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic       [             31:0] pwdata,
    input  logic       [              3:0] pstrb,
    input  logic       [              2:0] pprot,
    output logic                           pready,
    output logic       [             31:0] prdata,
    output logic                           pslverr,
    output ctrl_t                          ctrl,
    output logic                           plan_req_valid,
    input  logic                           plan_req_ready,
    output plan_req_t                      plan_req,
    input  logic                           plan_rsp_valid,
    input  plan_rsp_t                      plan_rsp,
    output logic                           count_wr_valid,
    output logic       [      COUNT_W-1:0] count_wr,
    input  logic                           count_wr_refused,
    output logic                           swap_req,
    input  logic                           swap_pending,
    input  logic                           flushing,
    input  logic                           active_bank,
    input  logic       [      COUNT_W-1:0] active_count,
    input  logic       [      COUNT_W-1:0] shadow_count,
    input  logic                           swap_done,
    output logic                           report_rd_valid,
    output logic                           report_rd_status,
    output logic       [STATS_INDEX_W-1:0] report_rd_index,
    input  logic                           report_rd_rsp_valid,
    input  logic       [             31:0] report_rd_rsp_data,
    input  logic       [      LEVEL_W-1:0] status_level,
    input  logic                           status_overflow,
    input  logic       [             31:0] status_lost_count,
    input  logic       [             31:0] stream_lost_count,
    input  logic       [             31:0] dropped_count,
    input  logic                           input_error,
    input  logic       [    MEM_PORTS-1:0] mem_event_valid,
    output logic       [    MEM_PORTS-1:0] mem_event_ready,
    input  mem_event_t                     mem_event          [MEM_PORTS],
    input  logic       [   MEM_LOST_W-1:0] mem_event_lost     [MEM_PORTS],
    output logic                           irq
);

  // ==========================================================================
  // Sizes and reset values
  // ==========================================================================

  localparam int WORD_W = 32;
  localparam int LOG_INDEX_W = $clog2(ERRLOG_ENTRIES);
  localparam int LOG_HELD_W = LOG_INDEX_W + 1;
  localparam int LOG_MISSED_W = 16;
  localparam int THRESH_W = LEVEL_W;
  localparam int SHIFT_W = 4;

  localparam logic [WORD_W-1:0] WATCHDOG_LIMIT = WATCHDOG_MAX;
  localparam logic [THRESH_W-1:0] THRESH_RESET = THRESH_W'(1);
  localparam logic [WORD_W-1:0] THRESH_LIMIT = CFG.STATUS_DEPTH;

  localparam logic [LOG_HELD_W-1:0] LOG_FULL = LOG_HELD_W'(ERRLOG_ENTRIES);
  localparam logic [15:0] PLAN_BANK_MASK = PLAN_ACTIVE_BASE ^ PLAN_SHADOW_BASE;

  // ==========================================================================
  // Control registers
  // ==========================================================================

  ctrl_t                settings;
  logic  [   IRQ_W-1:0] irq_status;
  logic  [   IRQ_W-1:0] irq_enable;
  logic  [THRESH_W-1:0] status_threshold;

  // Budget and share start at their largest values, so that a full load is
  // never capped before software programs them
  function automatic ctrl_t reset_settings();
    ctrl_t value;
    value                  = '0;
    value.scrub_enable     = 1'b1;
    value.detect_factor    = 8'h49;  // 4.5625 in UQ4.4
    value.watchdog         = $bits(value.watchdog)'(WATCHDOG_MAX);
    value.stall_timeout    = 16'd2048;
    value.decode_deadline  = 16'd16000;
    value.max_iterations   = $bits(value.max_iterations)'(20);
    value.iteration_budget = '1;
    value.carrier_share    = '1;
    value.norm_factor      = 3'd7;  // 0.875
    value.loop_kp_shift    = 4'd7;
    value.loop_ki_shift    = 4'd15;  // integral path off, it wanders below 3 dB
    value.noise_shift      = 8'd8;
    return value;
  endfunction

  assign ctrl = settings;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PLAN_REQ,
    ST_PLAN_RSP,
    ST_REPORT_REQ,
    ST_REPORT_RSP,
    ST_RESPOND
  } state_e;

  state_e state;

  typedef enum logic [1:0] {
    TARGET_LOCAL,
    TARGET_PLAN,
    TARGET_REPORT,
    TARGET_ERROR
  } target_e;

  logic                 access;
  logic                 write_access;
  target_e              target;
  logic                 local_write_error;
  logic                 local_hit;
  logic    [WORD_W-1:0] local_data;
  logic                 in_plan;
  logic                 in_stats;
  logic                 in_status_data;
  logic                 in_errlog;
  logic                 bank_active;

  assign access         = psel && penable && sweep_done && state == ST_IDLE;
  assign write_access   = access && pwrite;

  assign in_plan        = paddr >= PLAN_SHADOW_BASE && paddr <= PLAN_ACTIVE_LAST;
  assign in_stats       = paddr >= REG_STATS_BASE && paddr <= REG_STATS_LAST;
  assign in_status_data = paddr >= REG_STATUS_DATA0 && paddr <= REG_STATUS_DATA3;
  assign in_errlog      = paddr >= REG_ERRLOG_BASE && paddr <= REG_ERRLOG_LAST;
  assign bank_active    = (paddr & PLAN_BANK_MASK) != '0;

  always_comb begin
    if (paddr[1:0] != 2'b00) begin
      target = TARGET_ERROR;
    end else if (pwrite && pstrb != 4'hF) begin
      target = TARGET_ERROR;
    end else if (in_plan) begin
      target = (pwrite && bank_active) ? TARGET_ERROR : TARGET_PLAN;
    end else if (in_stats) begin
      target = (pwrite || int'(paddr[4:2]) >= NUM_OUTCOMES) ? TARGET_ERROR : TARGET_REPORT;
    end else if (in_status_data) begin
      target = pwrite ? TARGET_ERROR : TARGET_REPORT;
    end else if (!local_hit || (pwrite && local_write_error)) begin
      target = TARGET_ERROR;
    end else begin
      target = TARGET_LOCAL;
    end
  end

  // ==========================================================================
  // Local reads and write checks
  // ==========================================================================

  logic       [  LOG_HELD_W-1:0] log_held;
  logic       [LOG_MISSED_W-1:0] log_missed;
  logic       [      WORD_W-1:0] corrected_count;
  logic       [      WORD_W-1:0] uncorrected_count;
  logic       [      WORD_W-1:0] mem_lost_count;
  mem_event_t                    log_entry         [ERRLOG_ENTRIES];
  logic       [ LOG_INDEX_W-1:0] log_read_index;

  assign log_read_index = paddr[3+:LOG_INDEX_W];

  always_comb begin
    local_hit         = 1'b1;
    local_write_error = 1'b0;
    local_data        = '0;
    case (paddr)
      REG_ID: begin
        local_data        = RBD_ID;
        local_write_error = 1'b1;
      end
      REG_CTRL: begin
        local_data[CTRL_ENABLE_BIT] = settings.enable;
        local_data[CTRL_SCRUB_BIT]  = settings.scrub_enable;
      end
      REG_CARRIER_EN:   local_data = WORD_W'(settings.carrier_enable);
      REG_DETECT:       local_data = WORD_W'(settings.detect_factor);
      REG_WATCHDOG: begin
        local_data        = WORD_W'(settings.watchdog);
        local_write_error = pwdata > WATCHDOG_LIMIT;
      end
      REG_STALL:        local_data = WORD_W'(settings.stall_timeout);
      REG_DEADLINE:     local_data = WORD_W'(settings.decode_deadline);
      REG_ITER_MAX:     local_data = WORD_W'(settings.max_iterations);
      REG_ITER_BUDGET:  local_data = WORD_W'(settings.iteration_budget);
      REG_ITER_SHARE:   local_data = WORD_W'(settings.carrier_share);
      REG_NORM:         local_data = WORD_W'(settings.norm_factor);
      REG_LOOP: begin
        local_data[LOOP_KP_LSB+:SHIFT_W] = settings.loop_kp_shift;
        local_data[LOOP_KI_LSB+:SHIFT_W] = settings.loop_ki_shift;
      end
      REG_NOISE:        local_data = WORD_W'(settings.noise_shift);
      REG_PLAN_CTRL: begin
        local_data[PLAN_SWAP_BIT]     = swap_pending;
        local_data[PLAN_PENDING_BIT]  = swap_pending;
        local_data[PLAN_FLUSHING_BIT] = flushing;
        local_data[PLAN_BANK_BIT]     = active_bank;
      end
      REG_PLAN_COUNT: begin
        local_data[COUNT_W-1:0] = shadow_count;
        local_write_error       = count_wr_refused || pwdata[WORD_W-1:COUNT_W] != '0;
      end
      REG_PLAN_ACTIVE_COUNT: begin
        local_data[COUNT_W-1:0] = active_count;
        local_write_error       = 1'b1;
      end
      REG_IRQ_STATUS:   local_data[IRQ_W-1:0] = irq_status;
      REG_IRQ_ENABLE:   local_data[IRQ_W-1:0] = irq_enable;
      REG_STATUS_THRESH: begin
        local_data[THRESH_W-1:0] = status_threshold;
        local_write_error        = pwdata > THRESH_LIMIT;
      end
      REG_STATUS_LEVEL: begin
        local_data[LEVEL_W-1:0] = status_level;
        local_write_error       = 1'b1;
      end
      REG_STREAM_LOST: begin
        local_data        = stream_lost_count;
        local_write_error = 1'b1;
      end
      REG_STATUS_LOST: begin
        local_data        = status_lost_count;
        local_write_error = 1'b1;
      end
      REG_SAMPLES_DROPPED: begin
        local_data        = dropped_count;
        local_write_error = 1'b1;
      end
      REG_CORRECTED: begin
        local_data        = corrected_count;
        local_write_error = 1'b1;
      end
      REG_UNCORRECTED: begin
        local_data        = uncorrected_count;
        local_write_error = 1'b1;
      end
      REG_ERRLOG_COUNT: begin
        local_data[ERRLOG_HELD_LSB+:LOG_HELD_W]     = log_held;
        local_data[ERRLOG_MISSED_LSB+:LOG_MISSED_W] = log_missed;
        local_write_error                           = 1'b1;
      end
      REG_ERRLOG_CLEAR: local_data = '0;
      REG_MEM_LOST: begin
        local_data        = mem_lost_count;
        local_write_error = 1'b1;
      end
      default: begin
        local_hit         = in_errlog;
        local_write_error = 1'b1;
        if (in_errlog && LOG_HELD_W'(log_read_index) < log_held) begin
          if (!paddr[2]) begin
            local_data[ELW0_ADDRESS_LSB+:16] = log_entry[log_read_index].address;
            local_data[ELW0_SYNDROME_LSB+:8] = log_entry[log_read_index].syndrome;
            local_data[ELW0_MEM_LSB+:3]      = log_entry[log_read_index].mem;
            local_data[ELW0_UNCORR_BIT]      = log_entry[log_read_index].uncorrectable;
          end else begin
            local_data[ELW1_CTX_LSB+:CTX_W] = log_entry[log_read_index].tag.ctx;
            local_data[ELW1_GEN_LSB+:GEN_W] = log_entry[log_read_index].tag.gen;
          end
        end
      end
    endcase
  end

  // ==========================================================================
  // Access sequencing
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state   <= ST_IDLE;
      prdata  <= '0;
      pslverr <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (access) begin
            prdata  <= pwrite ? '0 : local_data;
            pslverr <= target == TARGET_ERROR;
            case (target)
              TARGET_PLAN: state <= ST_PLAN_REQ;
              TARGET_REPORT: state <= ST_REPORT_REQ;
              TARGET_LOCAL, TARGET_ERROR: state <= ST_RESPOND;
              default: state <= ST_RESPOND;
            endcase
          end
        end
        ST_PLAN_REQ: begin
          if (plan_req_ready) state <= ST_PLAN_RSP;
        end
        ST_PLAN_RSP: begin
          if (plan_rsp_valid) begin
            state   <= ST_RESPOND;
            prdata  <= plan_req.write ? '0 : plan_rsp.rdata;
            pslverr <= plan_rsp.error;
          end
        end
        ST_REPORT_REQ: state <= ST_REPORT_RSP;
        ST_RESPOND: state <= ST_IDLE;
        ST_REPORT_RSP: begin
          if (report_rd_rsp_valid) begin
            state  <= ST_RESPOND;
            prdata <= report_rd_rsp_data;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  assign pready          = state == ST_RESPOND;
  assign plan_req_valid  = state == ST_PLAN_REQ;
  assign report_rd_valid = state == ST_REPORT_REQ;

  always_ff @(posedge clk) begin
    if (access) begin
      plan_req.write   <= pwrite;
      plan_req.active  <= bank_active;
      plan_req.entry   <= paddr[4+:ENTRY_W];
      plan_req.word    <= paddr[3:2];
      plan_req.wdata   <= pwdata;
      report_rd_status <= in_status_data;
      report_rd_index  <= in_status_data ? STATS_INDEX_W'(paddr[3:2]) : paddr[2+:STATS_INDEX_W];
    end
  end

  // ==========================================================================
  // Register writes
  // ==========================================================================

  logic local_write;

  // The plan table owns both counts and judges a count write in the access
  // clock, so count_wr follows pwdata directly
  assign local_write    = write_access && target == TARGET_LOCAL;
  assign count_wr       = pwdata[COUNT_W-1:0];
  assign count_wr_valid = local_write && paddr == REG_PLAN_COUNT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings         <= reset_settings();
      irq_enable       <= '0;
      status_threshold <= THRESH_RESET;
      swap_req         <= 1'b0;
    end else begin
      swap_req <= local_write && paddr == REG_PLAN_CTRL && pwdata[PLAN_SWAP_BIT];
      if (local_write) begin
        case (paddr)
          REG_CTRL: begin
            settings.enable       <= pwdata[CTRL_ENABLE_BIT];
            settings.scrub_enable <= pwdata[CTRL_SCRUB_BIT];
          end
          REG_CARRIER_EN: settings.carrier_enable <= pwdata[$bits(settings.carrier_enable)-1:0];
          REG_DETECT: settings.detect_factor <= pwdata[$bits(settings.detect_factor)-1:0];
          REG_WATCHDOG: settings.watchdog <= pwdata[$bits(settings.watchdog)-1:0];
          REG_STALL: settings.stall_timeout <= pwdata[$bits(settings.stall_timeout)-1:0];
          REG_DEADLINE: settings.decode_deadline <= pwdata[$bits(settings.decode_deadline)-1:0];
          REG_ITER_MAX: settings.max_iterations <= pwdata[$bits(settings.max_iterations)-1:0];
          REG_ITER_BUDGET: begin
            settings.iteration_budget <= pwdata[$bits(settings.iteration_budget)-1:0];
          end
          REG_ITER_SHARE: settings.carrier_share <= pwdata[$bits(settings.carrier_share)-1:0];
          REG_NORM: settings.norm_factor <= pwdata[$bits(settings.norm_factor)-1:0];
          REG_LOOP: begin
            settings.loop_kp_shift <= pwdata[LOOP_KP_LSB+:SHIFT_W];
            settings.loop_ki_shift <= pwdata[LOOP_KI_LSB+:SHIFT_W];
          end
          REG_NOISE: settings.noise_shift <= pwdata[$bits(settings.noise_shift)-1:0];
          REG_IRQ_ENABLE: irq_enable <= pwdata[IRQ_W-1:0];
          REG_STATUS_THRESH: status_threshold <= pwdata[THRESH_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Error log
  // ==========================================================================

  localparam int FIRED_W = $clog2(MEM_PORTS + 1);
  localparam int POSITION_W = LOG_HELD_W + 1;
  localparam int LOST_SUM_W = MEM_LOST_W + $clog2(MEM_PORTS + 1) + 1;

  // Every port is taken in every clock, so a unit's event queue drains at its
  // own push rate and never fills behind another memory's errors. Events of
  // one clock go into the log in port order.
  logic                            events_open;
  logic                            log_clear;
  logic       [     MEM_PORTS-1:0] event_fire;
  logic       [    POSITION_W-1:0] event_position      [     MEM_PORTS];
  logic       [       FIRED_W-1:0] fired_count;
  logic       [       FIRED_W-1:0] fired_uncorrectable;
  logic       [       FIRED_W-1:0] fired_corrected;
  logic       [    LOG_HELD_W-1:0] held_base;
  logic       [    POSITION_W-1:0] log_room;
  logic       [    POSITION_W-1:0] stored_count;
  logic       [       FIRED_W-1:0] missed_count;
  logic       [    LOST_SUM_W-1:0] lost_sum;
  logic       [ERRLOG_ENTRIES-1:0] entry_write;
  mem_event_t                      entry_data          [ERRLOG_ENTRIES];

  function automatic logic [LOG_MISSED_W-1:0] missed_add(logic [LOG_MISSED_W-1:0] value,
                                                         logic [FIRED_W-1:0] step);
    logic [LOG_MISSED_W:0] sum;
    sum = {1'b0, value} + (LOG_MISSED_W + 1)'(step);
    return sum[LOG_MISSED_W] ? '1 : sum[LOG_MISSED_W-1:0];
  endfunction

  function automatic logic [WORD_W-1:0] count_add(logic [WORD_W-1:0] value,
                                                  logic [LOST_SUM_W-1:0] step);
    logic [WORD_W:0] sum;
    sum = {1'b0, value} + (WORD_W + 1)'(step);
    return sum[WORD_W] ? '1 : sum[WORD_W-1:0];
  endfunction

  assign mem_event_ready = {MEM_PORTS{events_open}};
  assign event_fire      = mem_event_valid & mem_event_ready;
  assign log_clear       = local_write && paddr == REG_ERRLOG_CLEAR && pwdata[ERRLOG_CLEAR_BIT];
  assign held_base       = log_clear ? '0 : log_held;

  // Ranks and counts
  always_comb begin
    fired_count = '0;
    fired_uncorrectable = '0;
    for (int port = 0; port < MEM_PORTS; port++) begin
      event_position[port] = POSITION_W'(held_base) + POSITION_W'(fired_count);
      if (event_fire[port]) begin
        fired_count = fired_count + 1'b1;
        if (mem_event[port].uncorrectable) fired_uncorrectable = fired_uncorrectable + 1'b1;
      end
    end
    fired_corrected = fired_count - fired_uncorrectable;
  end

  assign log_room = POSITION_W'(LOG_FULL) - POSITION_W'(held_base);
  assign stored_count = (POSITION_W'(fired_count) < log_room) ? POSITION_W'(fired_count) : log_room;
  assign missed_count = fired_count - FIRED_W'(stored_count);

  // Lost events
  always_comb begin
    lost_sum = LOST_SUM_W'(missed_count);
    for (int port = 0; port < MEM_PORTS; port++) begin
      lost_sum = lost_sum + LOST_SUM_W'(mem_event_lost[port]);
    end
  end

  // Entry writes
  always_comb begin
    for (int entry = 0; entry < ERRLOG_ENTRIES; entry++) begin
      entry_write[entry] = 1'b0;
      entry_data[entry]  = mem_event[0];
      for (int port = 0; port < MEM_PORTS; port++) begin
        if (event_fire[port] && event_position[port] == POSITION_W'(unsigned'(entry))) begin
          entry_write[entry] = 1'b1;
          entry_data[entry]  = mem_event[port];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ERRLOG_ENTRIES; entry++) begin
      if (entry_write[entry]) log_entry[entry] <= entry_data[entry];
    end
  end

  // Held count and counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_open       <= 1'b0;
      log_held          <= '0;
      log_missed        <= '0;
      corrected_count   <= '0;
      uncorrected_count <= '0;
      mem_lost_count    <= '0;
    end else begin
      events_open       <= 1'b1;
      log_held          <= held_base + LOG_HELD_W'(stored_count);
      log_missed        <= missed_add(log_clear ? '0 : log_missed, missed_count);
      corrected_count   <= count_add(corrected_count, LOST_SUM_W'(fired_corrected));
      uncorrected_count <= count_add(uncorrected_count, LOST_SUM_W'(fired_uncorrectable));
      mem_lost_count    <= count_add(log_clear ? '0 : mem_lost_count, lost_sum);
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set                      = '0;
    irq_set[IRQ_STATUS_THRESH]   = status_threshold != '0 && status_level >= status_threshold;
    irq_set[IRQ_STATUS_OVERFLOW] = status_overflow;
    irq_set[IRQ_ERRLOG]          = stored_count != '0;
    irq_set[IRQ_UNCORRECTABLE]   = fired_uncorrectable != '0;
    irq_set[IRQ_SWAP_DONE]       = swap_done;
    irq_set[IRQ_INPUT_ERROR]     = input_error;
  end

  assign irq       = (irq_status & irq_enable) != '0;
  assign irq_clear = (local_write && paddr == REG_IRQ_STATUS) ? pwdata[IRQ_W-1:0] : '0;

  // A source that fires in the clock of the clear keeps its bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic plan_stall;

  assign plan_stall = plan_req_valid && !plan_req_ready;

  assert property (@(posedge clk) disable iff (!rst_n) !sweep_done |-> !pready);
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  assert property (@(posedge clk) disable iff (!rst_n) plan_stall |=> plan_req_valid);
  assert property (@(posedge clk) disable iff (!rst_n) plan_stall |=> $stable(plan_req));
  assert property (@(posedge clk) disable iff (!rst_n) log_held <= LOG_FULL);
  assert property (@(posedge clk) disable iff (!rst_n) stored_count <= log_room);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pready));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pslverr));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(plan_req_valid));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(report_rd_valid));
`endif

endmodule
