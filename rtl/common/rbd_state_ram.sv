// ============================================================================
// rbd_state_ram.sv : per-context state RAM with SECDED and write forwarding
// ============================================================================

module rbd_state_ram #(
    parameter int WIDTH     = 64,
    parameter int DEPTH     = 64,
    parameter int SEGMENT_W = 64,
    parameter int ADDR_W    = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic              rd_valid,
    output logic [ADDR_W-1:0] rd_valid_addr,
    output logic [ WIDTH-1:0] rd_data,
    output logic              rd_corrected,
    output logic              rd_uncorrectable,
    output logic [       7:0] rd_syndrome,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

  // ==========================================================================
  // Code layout
  // ==========================================================================

  // Every segment but the last is SEGMENT_W bits wide
  localparam int SEGMENTS = (WIDTH + SEGMENT_W - 1) / SEGMENT_W;
  localparam int LAST_W = WIDTH - (SEGMENTS - 1) * SEGMENT_W;
  localparam int CHECK_W = $clog2(SEGMENT_W + $clog2(SEGMENT_W) + 1) + 1;
  localparam int LAST_CHECK_W = $clog2(LAST_W + $clog2(LAST_W) + 1) + 1;
  localparam int CODE_W = SEGMENT_W + CHECK_W;
  localparam int STORED_W = (SEGMENTS - 1) * CODE_W + LAST_W + LAST_CHECK_W;
  localparam int RAM_LATENCY = rbd_pkg::ram_read_latency(STORED_W, DEPTH);

  // Clocks from rd_en to rd_valid
  localparam int READ_LATENCY = RAM_LATENCY + 1;

  // ==========================================================================
  // Encode and store
  // ==========================================================================

  logic [STORED_W-1:0] write_code;
  logic [STORED_W-1:0] read_code;

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_encode
    localparam int DATA_W = (s == SEGMENTS - 1) ? LAST_W : SEGMENT_W;
    localparam int SEG_CHECK_W = (s == SEGMENTS - 1) ? LAST_CHECK_W : CHECK_W;

    rbd_secded_enc #(
        .DATA_W (DATA_W),
        .CHECK_W(SEG_CHECK_W)
    ) u_enc (
        .data(wr_data[s*SEGMENT_W+:DATA_W]),
        .code(write_code[s*CODE_W+:DATA_W+SEG_CHECK_W])
    );
  end

  rbd_ram_2p #(
      .WIDTH       (STORED_W),
      .DEPTH       (DEPTH),
      .SIZE_LATENCY(1'b1)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(write_code),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(read_code)
  );

  // ==========================================================================
  // Read tracking and write history
  // ==========================================================================

  // A read's data leaves the array without the writes issued from its own
  // clock on, so those writes are kept until the read returns and the
  // youngest one to its address replaces the stored word
  logic [RAM_LATENCY-1:0]                    read_busy;
  logic [RAM_LATENCY-1:0][       ADDR_W-1:0] read_addr;
  logic [RAM_LATENCY-1:0]                    history_valid;
  logic [RAM_LATENCY-1:0][       ADDR_W-1:0] history_addr;
  logic [RAM_LATENCY-1:0][        WIDTH-1:0] history_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy     <= '0;
      history_valid <= '0;
    end else begin
      read_busy[0]     <= rd_en;
      history_valid[0] <= wr_en;
      for (int age = 1; age < RAM_LATENCY; age++) begin
        read_busy[age]     <= read_busy[age-1];
        history_valid[age] <= history_valid[age-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    read_addr[0]    <= rd_addr;
    history_addr[0] <= wr_addr;
    history_data[0] <= wr_data;
    for (int age = 1; age < RAM_LATENCY; age++) begin
      read_addr[age]    <= read_addr[age-1];
      history_addr[age] <= history_addr[age-1];
      history_data[age] <= history_data[age-1];
    end
  end

  logic              returning;
  logic [ADDR_W-1:0] returning_addr;
  logic              forward_hit;
  logic [ WIDTH-1:0] forward_data;

  assign returning      = read_busy[RAM_LATENCY-1];
  assign returning_addr = read_addr[RAM_LATENCY-1];

  // Oldest first, so that the youngest matching write is the one kept
  always_comb begin
    forward_hit  = 1'b0;
    forward_data = '0;
    for (int age = RAM_LATENCY - 1; age >= 0; age--) begin
      if (history_valid[age] && history_addr[age] == returning_addr) begin
        forward_hit  = 1'b1;
        forward_data = history_data[age];
      end
    end
    if (wr_en && wr_addr == returning_addr) begin
      forward_hit  = 1'b1;
      forward_data = wr_data;
    end
  end

  // ==========================================================================
  // Decode and response register
  // ==========================================================================

  logic [   WIDTH-1:0]               corrected_data;
  logic [SEGMENTS-1:0]               segment_single;
  logic [SEGMENTS-1:0]               segment_double;
  logic [SEGMENTS-1:0][       7:0] segment_syndrome;
  logic [       7:0]                 first_syndrome;

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_decode
    localparam int DATA_W = (s == SEGMENTS - 1) ? LAST_W : SEGMENT_W;
    localparam int SEG_CHECK_W = (s == SEGMENTS - 1) ? LAST_CHECK_W : CHECK_W;

    logic [SEG_CHECK_W-1:0] syndrome;

    rbd_secded_dec #(
        .DATA_W (DATA_W),
        .CHECK_W(SEG_CHECK_W)
    ) u_dec (
        .code        (read_code[s*CODE_W+:DATA_W+SEG_CHECK_W]),
        .data        (corrected_data[s*SEGMENT_W+:DATA_W]),
        .syndrome    (syndrome),
        .single_error(segment_single[s]),
        .double_error(segment_double[s])
    );

    always_comb begin
      segment_syndrome[s]                  = '0;
      segment_syndrome[s][SEG_CHECK_W-1:0] = syndrome;
    end
  end

  always_comb begin
    first_syndrome = '0;
    for (int s = SEGMENTS - 1; s >= 0; s--) begin
      if (segment_single[s] || segment_double[s]) first_syndrome = segment_syndrome[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid         <= 1'b0;
      rd_corrected     <= 1'b0;
      rd_uncorrectable <= 1'b0;
    end else begin
      rd_valid         <= returning;
      rd_corrected     <= returning && !forward_hit && |segment_single && !(|segment_double);
      rd_uncorrectable <= returning && !forward_hit && |segment_double;
    end
  end

  always_ff @(posedge clk) begin
    if (returning) begin
      rd_valid_addr <= returning_addr;
      rd_data       <= forward_hit ? forward_data : corrected_data;
      rd_syndrome   <= forward_hit ? 8'd0 : first_syndrome;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int unsigned DEPTH_LIMIT = unsigned'(DEPTH);

  initial assert (CHECK_W <= 8);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rd_en, wr_en}));
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> 32'(rd_addr) < DEPTH_LIMIT);
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> 32'(wr_addr) < DEPTH_LIMIT);
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> ##READ_LATENCY rd_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> !(rd_corrected && rd_uncorrectable));
`endif

endmodule
