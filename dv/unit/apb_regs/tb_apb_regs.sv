// ============================================================================
// tb_apb_regs.sv : register file against the register map
// ============================================================================

module tb_apb_regs;
  import rbd_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int PORTS = NUM_MEM_PORTS;
  localparam int WATCHDOG_CLOCKS = 100000;
  localparam int SEED = 11;
  localparam int SWEEP_CLOCKS = 40;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                         sweep_done;
  logic           [       15:0] paddr;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic           [       31:0] pwdata;
  logic           [        3:0] pstrb;
  logic           [        2:0] pprot;
  logic                         pready;
  logic           [       31:0] prdata;
  logic                         pslverr;
  rbd_ctrl_t                    ctrl;
  logic                         plan_req_valid;
  logic                         plan_req_ready;
  rbd_plan_req_t                plan_req;
  logic                         plan_rsp_valid;
  rbd_plan_rsp_t                plan_rsp;
  logic                         count_wr_valid;
  logic           [COUNT_W-1:0] count_wr;
  logic                         count_wr_refused;
  logic                         swap_req;
  logic           [COUNT_W-1:0] shadow_count;
  logic                         swap_pending;
  logic                         flushing;
  logic                         active_bank;
  logic           [COUNT_W-1:0] active_count;
  logic                         swap_done;
  logic                         report_rd_valid;
  logic                         report_rd_status;
  logic           [        6:0] report_rd_index;
  logic                         report_rd_rsp_valid;
  logic           [       31:0] report_rd_rsp_data;
  logic           [        6:0] status_level;
  logic                         status_overflow;
  logic           [       31:0] status_lost_count;
  logic           [       31:0] stream_lost_count;
  logic           [       31:0] dropped_count;
  logic                         input_error;
  logic           [  PORTS-1:0] mem_event_valid;
  logic           [  PORTS-1:0] mem_event_ready;
  rbd_mem_event_t               mem_event           [PORTS];
  logic           [ MEM_LOST_W-1:0] mem_event_lost      [PORTS];
  logic                         irq;

  rbd_apb_regs u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .sweep_done         (sweep_done),
      .paddr              (paddr),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .pready             (pready),
      .prdata             (prdata),
      .pslverr            (pslverr),
      .ctrl               (ctrl),
      .plan_req_valid     (plan_req_valid),
      .plan_req_ready     (plan_req_ready),
      .plan_req           (plan_req),
      .plan_rsp_valid     (plan_rsp_valid),
      .plan_rsp           (plan_rsp),
      .count_wr_valid     (count_wr_valid),
      .count_wr           (count_wr),
      .count_wr_refused   (count_wr_refused),
      .swap_req           (swap_req),
      .swap_pending       (swap_pending),
      .flushing           (flushing),
      .active_bank        (active_bank),
      .active_count       (active_count),
      .shadow_count       (shadow_count),
      .swap_done          (swap_done),
      .report_rd_valid    (report_rd_valid),
      .report_rd_status   (report_rd_status),
      .report_rd_index    (report_rd_index),
      .report_rd_rsp_valid(report_rd_rsp_valid),
      .report_rd_rsp_data (report_rd_rsp_data),
      .status_level       (status_level),
      .status_overflow    (status_overflow),
      .status_lost_count  (status_lost_count),
      .stream_lost_count  (stream_lost_count),
      .dropped_count      (dropped_count),
      .input_error        (input_error),
      .mem_event_valid    (mem_event_valid),
      .mem_event_ready    (mem_event_ready),
      .mem_event          (mem_event),
      .mem_event_lost     (mem_event_lost),
      .irq                (irq)
  );

  int errors = 0;
  int cycles = 0;

  task automatic fail(string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CLOCKS) $fatal(1, "watchdog");
  end

  // ==========================================================================
  // Register map model
  // ==========================================================================

  typedef struct {
    logic [15:0] address;
    logic [31:0] reset_value;
    logic [31:0] mask;
  } rw_reg_t;

  rw_reg_t rw_regs[$] = '{
      '{REG_CTRL, 32'h2, 32'h3},
      '{REG_CARRIER_EN, 32'h0, 32'hFFFF},
      '{REG_DETECT, 32'h49, 32'hFF},
      '{REG_WATCHDOG, 32'd19500, 32'h7FFF},
      '{REG_STALL, 32'd2048, 32'hFFFF},
      '{REG_DEADLINE, 32'd16000, 32'hFFFF},
      '{REG_ITER_MAX, 32'd20, 32'h3F},
      '{REG_ITER_BUDGET, 32'hFFFFF, 32'hFFFFF},
      '{REG_ITER_SHARE, 32'hFFFF, 32'hFFFF},
      '{REG_NORM, 32'd7, 32'h7},
      '{REG_LOOP, 32'hF7, 32'hFF},
      '{REG_NOISE, 32'd8, 32'hFF},
      '{REG_PLAN_COUNT, 32'd0, 32'h3FF},
      '{REG_IRQ_ENABLE, 32'd0, 32'h3F},
      '{REG_STATUS_THRESH, 32'd1, 32'h7F}
  };

  logic [31:0] shadow[logic [15:0]];

  function automatic logic [31:0] expected_ro(logic [15:0] address);
    case (address)
      REG_ID: return RBD_ID;
      REG_PLAN_ACTIVE_COUNT: return 32'(active_count);
      REG_STATUS_LEVEL: return 32'(status_level);
      REG_STREAM_LOST: return stream_lost_count;
      REG_STATUS_LOST: return status_lost_count;
      REG_SAMPLES_DROPPED: return dropped_count;
      default: return '0;
    endcase
  endfunction

  logic [15:0] ro_regs[$] = '{
      REG_ID,
      REG_PLAN_ACTIVE_COUNT,
      REG_STATUS_LEVEL,
      REG_STREAM_LOST,
      REG_STATUS_LOST,
      REG_SAMPLES_DROPPED,
      REG_CORRECTED,
      REG_ERRLOG_COUNT,
      REG_UNCORRECTED,
      REG_MEM_LOST
  };

  // ==========================================================================
  // APB master
  // ==========================================================================

  task automatic apb(input logic write, input logic [15:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data, output logic error);
    repeat ($urandom_range(0, 2)) @(negedge clk);
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= strobe;
    pprot   <= 3'($urandom);
    @(negedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    read_data = prdata;
    error     = pslverr;
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write_expect(logic [15:0] address, logic [31:0] data, bit expect_error);
    logic [31:0] unused;
    logic        error;
    apb(1'b1, address, data, 4'hF, unused, error);
    if (error !== expect_error) begin
      fail($sformatf("write %04x: pslverr %0d, expected %0d", address, error, expect_error));
    end
  endtask

  task automatic read_expect(logic [15:0] address, logic [31:0] value, bit expect_error);
    logic [31:0] data;
    logic        error;
    apb(1'b0, address, '0, 4'h0, data, error);
    if (error !== expect_error) begin
      fail($sformatf("read %04x: pslverr %0d, expected %0d", address, error, expect_error));
    end else if (!expect_error && data !== value) begin
      fail($sformatf("read %04x: %08x, expected %08x", address, data, value));
    end
  endtask

  // ==========================================================================
  // Plan table model
  // ==========================================================================

  logic          [31:0] bank_data  [2][logic [12:0]];
  int                   plan_delay;
  bit                   plan_busy;
  rbd_plan_req_t        plan_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_req_ready <= 1'b0;
      plan_rsp_valid <= 1'b0;
      plan_rsp       <= '0;
      plan_busy = 1'b0;
    end else begin
      plan_rsp_valid <= 1'b0;
      if (plan_req_valid && plan_req_ready) begin
        plan_busy  = 1'b1;
        plan_taken = plan_req;
        plan_delay = $urandom_range(0, 3);
      end else if (plan_busy) begin
        if (plan_delay == 0) begin
          plan_busy = 1'b0;
          plan_rsp_valid <= 1'b1;
          plan_rsp.error <= plan_taken.write && (swap_pending || flushing);
          plan_rsp.rdata <= '0;
          if (plan_taken.write && !(swap_pending || flushing)) begin
            bank_data[plan_taken.active][{plan_taken.entry, plan_taken.word}] = plan_taken.wdata;
          end else if (!plan_taken.write) begin
            plan_rsp.rdata <=
                bank_data[plan_taken.active].exists({plan_taken.entry, plan_taken.word}) ?
                bank_data[plan_taken.active][{plan_taken.entry, plan_taken.word}] : 32'hDEAD_0000;
          end
        end else begin
          plan_delay--;
        end
      end
      plan_req_ready <= $urandom_range(0, 1) == 1;
    end
  end

  // Both counts live in the plan table, which refuses a count write in the
  // access clock
  assign count_wr_refused = swap_pending || flushing || count_wr > 10'd512;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_count <= '0;
    else if (count_wr_valid && !count_wr_refused) shadow_count <= count_wr;
  end

  // ==========================================================================
  // Report read port model
  // ==========================================================================

  logic [127:0] record_queue  [  $];
  logic [ 31:0] stats_value   [128];
  int           swap_requests;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_rd_rsp_valid <= 1'b0;
      report_rd_rsp_data  <= '0;
    end else begin
      report_rd_rsp_valid <= report_rd_valid;
      if (report_rd_valid) begin
        if (report_rd_status) begin
          report_rd_rsp_data <= (record_queue.size() == 0) ? '0 :
              record_queue[0][32*report_rd_index[1:0]+:32];
          if (report_rd_index[1:0] == 2'd3 && record_queue.size() != 0) begin
            void'(record_queue.pop_front());
          end
        end else begin
          report_rd_rsp_data <= stats_value[report_rd_index];
        end
      end
      if (swap_req) swap_requests++;
    end
  end

  // ==========================================================================
  // Memory error sources
  // ==========================================================================

  rbd_mem_event_t             sent_events  [    $];
  int                         event_budget [PORTS];
  logic           [PORTS-1:0] inject_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_event_valid <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (mem_event_valid[port] && mem_event_ready[port]) begin
          sent_events.push_back(mem_event[port]);
          mem_event_valid[port] <= 1'b0;
        end
        if ((!mem_event_valid[port] || mem_event_ready[port]) &&
            (inject_mask[port] || (event_budget[port] > 0 && $urandom_range(0, 3) == 0))) begin
          if (inject_mask[port]) inject_mask[port] = 1'b0;
          else event_budget[port]--;
          mem_event_valid[port]         <= 1'b1;
          mem_event[port].mem           <= rbd_mem_e'(port);
          mem_event[port].uncorrectable <= $urandom_range(0, 3) == 0;
          mem_event[port].address       <= 16'($urandom);
          mem_event[port].syndrome      <= 8'($urandom);
          mem_event[port].tag           <= 10'($urandom);
        end
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check_reset_values();
    foreach (rw_regs[index]) read_expect(rw_regs[index].address, rw_regs[index].reset_value, 1'b0);
    foreach (ro_regs[index]) read_expect(ro_regs[index], expected_ro(ro_regs[index]), 1'b0);
    read_expect(REG_PLAN_CTRL, 32'h0, 1'b0);
    read_expect(REG_IRQ_STATUS, 32'h0, 1'b0);
    if (ctrl.enable !== 1'b0 || ctrl.carrier_enable !== '0 || ctrl.watchdog !== 15'd19500 ||
        ctrl.stall_timeout !== 16'd2048 || ctrl.decode_deadline !== 16'd16000 ||
        ctrl.max_iterations !== 6'd20 || ctrl.norm_factor !== 3'd7 ||
        ctrl.detect_factor !== 8'h49) begin
      fail($sformatf("ctrl reset value %p", ctrl));
    end
    if (irq !== 1'b0) fail("irq set after reset");
  endtask

  task automatic check_access_types();
    logic [31:0] value;
    logic [31:0] model [logic [15:0]];
    foreach (rw_regs[index]) model[rw_regs[index].address] = rw_regs[index].reset_value;

    // Read-write registers
    repeat (3) begin
      foreach (rw_regs[index]) begin
        value = $urandom;
        if (rw_regs[index].address == REG_WATCHDOG) value = 32'($urandom_range(0, 19500));
        if (rw_regs[index].address == REG_PLAN_COUNT) value = 32'($urandom_range(0, 512));
        if (rw_regs[index].address == REG_STATUS_THRESH) value = 32'($urandom_range(0, 64));
        if (rw_regs[index].address == REG_IRQ_ENABLE) value = 32'h0;
        write_expect(rw_regs[index].address, value, 1'b0);
        model[rw_regs[index].address] = value & rw_regs[index].mask;
      end
      foreach (rw_regs[index]) begin
        read_expect(rw_regs[index].address, model[rw_regs[index].address], 1'b0);
      end
      check_ctrl(model);
    end

    // Read-only registers refuse writes and keep their value
    foreach (ro_regs[index]) begin
      write_expect(ro_regs[index], 32'hFFFF_FFFF, 1'b1);
      read_expect(ro_regs[index], expected_ro(ro_regs[index]), 1'b0);
    end
    read_expect(REG_ERRLOG_CLEAR, '0, 1'b0);
    write_expect(REG_ERRLOG_CLEAR, 32'hFFFF_FFFE, 1'b0);
    write_expect(REG_STATUS_DATA0, 32'h1, 1'b1);
    write_expect(REG_STATUS_DATA3, 32'h1, 1'b1);
    write_expect(REG_STATS_BASE, 32'h1, 1'b1);
    write_expect(REG_ERRLOG_BASE, 32'h1, 1'b1);

    // Error responses
    write_expect(REG_WATCHDOG, 32'd19501, 1'b1);
    read_expect(REG_WATCHDOG, model[REG_WATCHDOG], 1'b0);
    write_expect(REG_WATCHDOG, 32'd19500, 1'b0);
    write_expect(REG_PLAN_COUNT, 32'd513, 1'b1);
    write_expect(REG_PLAN_COUNT, 32'd512, 1'b0);
    write_expect(REG_PLAN_COUNT, 32'h0001_0005, 1'b1);
    read_expect(REG_PLAN_COUNT, 32'd512, 1'b0);
    write_expect(REG_STATUS_THRESH, 32'd64, 1'b0);
    write_expect(REG_STATUS_THRESH, 32'd65, 1'b1);
    write_expect(REG_STATUS_THRESH, 32'h0000_0101, 1'b1);
    read_expect(REG_STATUS_THRESH, 32'd64, 1'b0);
    write_expect(REG_STATUS_THRESH, model[REG_STATUS_THRESH], 1'b0);
    read_expect(16'h0034, '0, 1'b1);
    read_expect(16'h008C, '0, 1'b1);
    read_expect(16'h0200, '0, 1'b1);
    read_expect(16'h3FFC, '0, 1'b1);
    read_expect(16'h8000, '0, 1'b1);
    read_expect(16'hFFFC, '0, 1'b1);
    read_expect(REG_STATS_BASE + 16'h18, '0, 1'b1);
    read_expect(REG_STATS_BASE + 16'h1C, '0, 1'b1);
    read_expect(REG_CTRL + 16'h2, '0, 1'b1);
    begin
      logic [31:0] unused;
      logic        error;
      apb(1'b1, REG_DETECT, 32'h55, 4'h3, unused, error);
      if (error !== 1'b1) fail("partial write accepted");
      read_expect(REG_DETECT, model[REG_DETECT], 1'b0);
    end
  endtask

  task automatic check_ctrl(logic [31:0] model[logic [15:0]]);
    if (ctrl.enable !== model[REG_CTRL][0] || ctrl.scrub_enable !== model[REG_CTRL][1] ||
        ctrl.carrier_enable !== model[REG_CARRIER_EN][15:0] ||
        ctrl.detect_factor !== model[REG_DETECT][7:0] ||
        ctrl.watchdog !== model[REG_WATCHDOG][14:0] ||
        ctrl.stall_timeout !== model[REG_STALL][15:0] ||
        ctrl.decode_deadline !== model[REG_DEADLINE][15:0] ||
        ctrl.max_iterations !== model[REG_ITER_MAX][5:0] ||
        ctrl.iteration_budget !== model[REG_ITER_BUDGET][19:0] ||
        ctrl.carrier_share !== model[REG_ITER_SHARE][15:0] ||
        ctrl.norm_factor !== model[REG_NORM][2:0] ||
        ctrl.loop_kp_shift !== model[REG_LOOP][3:0] ||
        ctrl.loop_ki_shift !== model[REG_LOOP][7:4] ||
        ctrl.noise_shift !== model[REG_NOISE][7:0] ||
        shadow_count !== model[REG_PLAN_COUNT][9:0]) begin
      fail($sformatf("ctrl output %p", ctrl));
    end
  endtask

  task automatic check_plan();
    logic [15:0] address;
    logic [31:0] value;
    logic [31:0] written [logic [15:0]];

    // Shadow and active bank writes
    repeat (20) begin
      address = PLAN_SHADOW_BASE + 16'({$urandom_range(0, 511), 4'h0}) +
          16'(4 * $urandom_range(0, 3));
      value = $urandom;
      write_expect(address, value, 1'b0);
      written[address] = value;
      write_expect(address | 16'h2000, value, 1'b1);
    end
    foreach (written[key]) read_expect(key, written[key], 1'b0);
    bank_data[1][13'h0005] = 32'h1234_5678;
    read_expect(PLAN_ACTIVE_BASE + 16'h0014, 32'h1234_5678, 1'b0);

    // Swap request and the refusal window
    write_expect(REG_PLAN_CTRL, 32'h1, 1'b0);
    if (swap_requests != 1) fail("swap request not seen");
    swap_pending = 1'b1;
    read_expect(REG_PLAN_CTRL, 32'h3, 1'b0);
    write_expect(PLAN_SHADOW_BASE + 16'h0100, 32'h1, 1'b1);
    write_expect(REG_PLAN_COUNT, 32'h5, 1'b1);
    swap_pending = 1'b0;
    flushing     = 1'b1;
    read_expect(REG_PLAN_CTRL, 32'h4, 1'b0);
    write_expect(PLAN_SHADOW_BASE + 16'h0100, 32'h1, 1'b1);
    write_expect(REG_PLAN_COUNT, 32'h5, 1'b1);
    flushing     = 1'b0;
    active_bank  = 1'b1;
    active_count = 10'd77;
    read_expect(REG_PLAN_CTRL, 32'h8, 1'b0);
    read_expect(REG_PLAN_ACTIVE_COUNT, 32'd77, 1'b0);
    write_expect(REG_PLAN_COUNT, 32'h5, 1'b0);
    write_expect(REG_PLAN_CTRL, 32'h0, 1'b0);
    write_expect(REG_PLAN_CTRL, 32'hFFFF_FFFE, 1'b0);
    if (swap_requests != 1) fail("swap request raised by a write with bit 0 clear");
  endtask

  task automatic check_status_fifo();
    logic [127:0] record;
    for (int index = 0; index < 128; index++) stats_value[index] = $urandom;
    repeat (4) begin
      record = {$urandom, $urandom, $urandom, $urandom};
      record_queue.push_back(record);
    end
    for (int entry = 0; entry < 4; entry++) begin
      record = record_queue[0];
      read_expect(REG_STATUS_DATA0, record[31:0], 1'b0);
      read_expect(REG_STATUS_DATA0 + 4, record[63:32], 1'b0);
      read_expect(REG_STATUS_DATA0, record[31:0], 1'b0);
      read_expect(REG_STATUS_DATA0 + 8, record[95:64], 1'b0);
      if (record_queue.size() != 4 - entry) fail("status FIFO popped early");
      read_expect(REG_STATUS_DATA3, record[127:96], 1'b0);
      if (record_queue.size() != 3 - entry) fail("status FIFO not popped on the last word");
    end
    read_expect(REG_STATUS_DATA3, '0, 1'b0);
    for (int carrier = 0; carrier < 16; carrier++) begin
      for (int outcome = 0; outcome < NUM_OUTCOMES; outcome++) begin
        read_expect(REG_STATS_BASE + 16'(carrier * 32 + outcome * 4),
                    stats_value[carrier*8+outcome], 1'b0);
      end
    end
  endtask

  task automatic check_irq();
    // Every source, with its enable
    write_expect(REG_IRQ_STATUS, 32'h3F, 1'b0);
    write_expect(REG_STATUS_THRESH, 32'd10, 1'b0);
    read_expect(REG_IRQ_STATUS, 32'h0, 1'b0);
    @(negedge clk);
    status_level = 7'd10;
    @(negedge clk);
    status_level = 7'd2;
    @(negedge clk);
    status_overflow = 1'b1;
    swap_done       = 1'b1;
    input_error     = 1'b1;
    @(negedge clk);
    status_overflow = 1'b0;
    swap_done       = 1'b0;
    input_error     = 1'b0;
    read_expect(REG_IRQ_STATUS, 32'h33, 1'b0);
    if (irq !== 1'b0) fail("irq without an enable");
    write_expect(REG_IRQ_ENABLE, 32'h10, 1'b0);
    @(posedge clk);
    if (irq !== 1'b1) fail("irq not raised");
    write_expect(REG_IRQ_STATUS, 32'h10, 1'b0);
    @(posedge clk);
    if (irq !== 1'b0) fail("irq not cleared by W1C");
    read_expect(REG_IRQ_STATUS, 32'h23, 1'b0);
    read_expect(REG_SAMPLES_DROPPED, dropped_count, 1'b0);

    // A level at the threshold sets the bit again after a clear
    status_level = 7'd12;
    write_expect(REG_IRQ_STATUS, 32'h01, 1'b0);
    read_expect(REG_IRQ_STATUS, 32'h23, 1'b0);
    status_level = 7'd3;
    write_expect(REG_IRQ_STATUS, 32'h3F, 1'b0);
    read_expect(REG_IRQ_STATUS, 32'h00, 1'b0);
    write_expect(REG_IRQ_ENABLE, 32'h00, 1'b0);
  endtask

  task automatic check_error_log();
    int             total;
    int             corrected;
    int             uncorrected;
    rbd_mem_event_t entry;
    for (int port = 0; port < PORTS; port++) event_budget[port] = 8;
    total = 8 * PORTS;
    write_expect(REG_IRQ_ENABLE, 32'h0C, 1'b0);
    while (sent_events.size() < total) @(posedge clk);
    repeat (3) @(posedge clk);
    if (irq !== 1'b1) fail("error log interrupt not raised");
    corrected   = 0;
    uncorrected = 0;
    foreach (sent_events[index]) begin
      if (sent_events[index].uncorrectable) uncorrected++;
      else corrected++;
    end
    read_expect(REG_ERRLOG_COUNT, 32'(16 | ((total - 16) << 16)), 1'b0);
    read_expect(REG_MEM_LOST, 32'(total - 16), 1'b0);
    read_expect(REG_CORRECTED, 32'(corrected), 1'b0);
    read_expect(REG_UNCORRECTED, 32'(uncorrected), 1'b0);
    for (int index = 0; index < 16; index++) begin
      entry = sent_events[index];
      read_expect(REG_ERRLOG_BASE + 16'(8 * index), {
                  4'h0, entry.uncorrectable, entry.mem, entry.syndrome, entry.address}, 1'b0);
      read_expect(REG_ERRLOG_BASE + 16'(8 * index + 4), 32'({entry.tag.gen, 2'b00, entry.tag.ctx}),
                  1'b0);
    end
    read_expect(REG_IRQ_STATUS, (uncorrected > 0) ? 32'h0C : 32'h04, 1'b0);
    write_expect(REG_IRQ_STATUS, 32'h0C, 1'b0);
    if (irq !== 1'b0) fail("irq not cleared");
    write_expect(REG_IRQ_ENABLE, 32'h00, 1'b0);
  endtask

  // ==========================================================================
  // Error log clear
  // ==========================================================================

  // Compare the log with every event taken since the last clear
  task automatic check_log_contents(int corrected_before, int uncorrected_before);
    int             held;
    int             corrected;
    int             uncorrected;
    rbd_mem_event_t entry;
    held = (sent_events.size() < 16) ? sent_events.size() : 16;
    read_expect(REG_ERRLOG_COUNT, 32'(held | ((sent_events.size() - held) << 16)), 1'b0);
    for (int index = 0; index < 16; index++) begin
      entry = (index < held) ? sent_events[index] : '0;
      read_expect(REG_ERRLOG_BASE + 16'(8 * index), (index < held) ? {
                  4'h0, entry.uncorrectable, entry.mem, entry.syndrome, entry.address} : '0,
                  1'b0);
      read_expect(REG_ERRLOG_BASE + 16'(8 * index + 4),
                  (index < held) ? 32'({entry.tag.gen, 2'b00, entry.tag.ctx}) : '0, 1'b0);
    end
    corrected   = corrected_before;
    uncorrected = uncorrected_before;
    foreach (sent_events[index]) begin
      if (sent_events[index].uncorrectable) uncorrected++;
      else corrected++;
    end
    read_expect(REG_CORRECTED, 32'(corrected), 1'b0);
    read_expect(REG_UNCORRECTED, 32'(uncorrected), 1'b0);
  endtask

  // Events offered on the given ports for exactly one clock
  task automatic inject_events(logic [PORTS-1:0] ports);
    @(negedge clk);
    inject_mask = ports;
    repeat (2) @(posedge clk);
    @(negedge clk);
    if (inject_mask != '0 || mem_event_valid != '0) fail("injected events not taken");
  endtask

  // The clear lands in the access clock, so events offered from the setup
  // clock are taken in the clock of the clear
  task automatic clear_with_events(logic [PORTS-1:0] ports);
    @(negedge clk);
    psel        <= 1'b1;
    penable     <= 1'b0;
    pwrite      <= 1'b1;
    paddr       <= REG_ERRLOG_CLEAR;
    pwdata      <= 32'h1;
    pstrb       <= 4'hF;
    inject_mask = ports;
    @(negedge clk);
    penable <= 1'b1;
    sent_events.delete();
    do @(posedge clk); while (!pready);
    if (pslverr) fail("error log clear refused");
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  function automatic int count_uncorrectable();
    int total = 0;
    foreach (sent_events[index]) if (sent_events[index].uncorrectable) total++;
    return total;
  endfunction

  task automatic check_error_log_clear();
    int corrected;
    int uncorrected;
    uncorrected = count_uncorrectable();
    corrected   = sent_events.size() - uncorrected;

    // Plain clear of a full log keeps the totals
    write_expect(REG_IRQ_STATUS, 32'h3F, 1'b0);
    write_expect(REG_ERRLOG_CLEAR, 32'h0, 1'b0);
    check_log_contents(0, 0);
    write_expect(REG_ERRLOG_CLEAR, 32'h1, 1'b0);
    sent_events.delete();
    check_log_contents(corrected, uncorrected);
    read_expect(REG_IRQ_STATUS, 32'h0, 1'b0);

    // First events after the clear fill the log from entry 0, in port order
    inject_events(5'b10110);
    check_log_contents(corrected, uncorrected);
    read_expect(REG_IRQ_STATUS, 32'(4 | (count_uncorrectable() > 0 ? 8 : 0)), 1'b0);

    // Errors in the clock of the clear are kept as the first entries
    uncorrected += count_uncorrectable();
    corrected += sent_events.size() - count_uncorrectable();
    write_expect(REG_IRQ_STATUS, 32'h3F, 1'b0);
    clear_with_events(5'b01001);
    if (sent_events.size() != 2) fail("events in the clock of the clear not taken");
    check_log_contents(corrected, uncorrected);
    read_expect(REG_IRQ_STATUS, 32'(4 | (count_uncorrectable() > 0 ? 8 : 0)), 1'b0);

    // Five events in one clock against two free entries
    inject_events(5'b11111);
    inject_events(5'b11111);
    inject_events(5'b00011);
    check_log_contents(corrected, uncorrected);
    inject_events(5'b11111);
    check_log_contents(corrected, uncorrected);
    read_expect(REG_ERRLOG_COUNT, 32'(16 | (3 << 16)), 1'b0);

    // A clear with nothing arriving empties the log and its overflow count
    uncorrected += count_uncorrectable();
    corrected += sent_events.size() - count_uncorrectable();
    clear_with_events('0);
    check_log_contents(corrected, uncorrected);
    read_expect(REG_ERRLOG_COUNT, 32'h0, 1'b0);
    write_expect(REG_IRQ_STATUS, 32'h3F, 1'b0);
  endtask

  // ==========================================================================
  // Lost event count
  // ==========================================================================

  // Lost counts on every port for the given clocks, returning their sum
  task automatic drive_lost(int clocks, int most, output int total);
    total = 0;
    repeat (clocks) begin
      @(negedge clk);
      for (int port = 0; port < PORTS; port++) begin
        mem_event_lost[port] = MEM_LOST_W'($urandom_range(0, most));
        total += int'(mem_event_lost[port]);
      end
    end
    @(negedge clk);
    for (int port = 0; port < PORTS; port++) mem_event_lost[port] = '0;
  endtask

  task automatic check_lost_count();
    int total;
    int more;

    // Counts from every source add up, and the log's own misses with them
    read_expect(REG_MEM_LOST, 32'h0, 1'b0);
    drive_lost(50, (1 << MEM_LOST_W) - 1, total);
    read_expect(REG_MEM_LOST, 32'(total), 1'b0);
    inject_events('1);
    inject_events('1);
    inject_events('1);
    read_expect(REG_ERRLOG_COUNT, 32'(16 | ((3 * PORTS - 16) << 16)), 1'b0);
    read_expect(REG_MEM_LOST, 32'(total + 3 * PORTS - 16), 1'b0);
    drive_lost(20, 2, more);
    read_expect(REG_MEM_LOST, 32'(total + more + 3 * PORTS - 16), 1'b0);

    // A clear empties it, and a count in the access clock of the clear is kept
    clear_with_events('0);
    read_expect(REG_MEM_LOST, 32'h0, 1'b0);
    @(negedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= REG_ERRLOG_CLEAR;
    pwdata  <= 32'h1;
    pstrb   <= 4'hF;
    @(negedge clk);
    penable <= 1'b1;
    mem_event_lost[PORTS-1] = MEM_LOST_W'(5);
    @(negedge clk);
    mem_event_lost[PORTS-1] = '0;
    do @(posedge clk); while (!pready);
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    sent_events.delete();
    read_expect(REG_MEM_LOST, 32'd5, 1'b0);

    // Saturation, from a preloaded value close to it
    @(negedge clk);
    u_dut.mem_lost_count = 32'hFFFF_FFF0;
    drive_lost(4, (1 << MEM_LOST_W) - 1, total);
    read_expect(REG_MEM_LOST, (total >= 15) ? 32'hFFFF_FFFF : 32'hFFFF_FFF0 + 32'(total), 1'b0);
    write_expect(REG_ERRLOG_CLEAR, 32'h1, 1'b0);
    read_expect(REG_MEM_LOST, 32'h0, 1'b0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic reset_with_sweep(bit access_at_release);
    logic [31:0] data;
    logic        error;
    int          waited;
    @(negedge clk);
    rst_n        = 1'b0;
    sweep_done   = 1'b0;
    active_bank  = 1'b0;
    active_count = '0;
    status_level = '0;
    psel    <= 1'b0;
    penable <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Access in the first clock after reset, held until the sweep ends
    if (access_at_release) begin
      psel    <= 1'b1;
      pwrite  <= 1'b0;
      paddr   <= REG_ID;
      penable <= 1'b0;
      @(negedge clk);
      penable <= 1'b1;
      waited = 0;
      fork
        begin
          repeat (SWEEP_CLOCKS) @(negedge clk);
          sweep_done = 1'b1;
        end
      join_none
      do begin
        @(posedge clk);
        waited++;
        if (pready && !sweep_done) fail("pready before the sweep ended");
      end while (!pready);
      if (prdata !== RBD_ID || pslverr) fail("first access after reset");
      if (waited < SWEEP_CLOCKS) fail("first access did not wait for the sweep");
      @(negedge clk);
      psel    <= 1'b0;
      penable <= 1'b0;
    end else begin
      repeat (SWEEP_CLOCKS) @(negedge clk);
      sweep_done = 1'b1;
    end
  endtask

  initial begin
    process::self().srandom(SEED);
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    pstrb             = '0;
    pprot             = '0;
    sweep_done        = 1'b0;
    swap_pending      = 1'b0;
    flushing          = 1'b0;
    active_bank       = 1'b0;
    active_count      = '0;
    status_level      = '0;
    swap_done         = 1'b0;
    status_level      = '0;
    status_overflow   = 1'b0;
    status_lost_count = 32'd3;
    stream_lost_count = 32'd9;
    dropped_count     = 32'd7;
    input_error       = 1'b0;
    swap_requests     = 0;
    for (int port = 0; port < PORTS; port++) event_budget[port] = 0;
    for (int port = 0; port < PORTS; port++) mem_event_lost[port] = '0;
    inject_mask = '0;

    reset_with_sweep(1'b1);
    check_reset_values();
    check_access_types();
    check_plan();
    check_status_fifo();
    check_irq();

    // Reset with error events and a register access in flight
    for (int port = 0; port < PORTS; port++) event_budget[port] = 4;
    fork
      begin
        logic [31:0] data;
        logic        error;
        apb(1'b1, REG_CTRL, 32'h1, 4'hF, data, error);
      end
      begin
        repeat (4) @(posedge clk);
      end
    join_any
    disable fork;
    for (int port = 0; port < PORTS; port++) event_budget[port] = 0;
    reset_with_sweep(1'b1);
    sent_events.delete();
    check_reset_values();
    check_error_log();
    check_error_log_clear();
    check_lost_count();

    $display("checks done, %0d swap requests", swap_requests);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
