// ============================================================================
// rbd_ldpc_group.sv : one 40-lane group, memories and min-sum lanes
// ============================================================================

module rbd_ldpc_group
  import rbd_pkg::*;
  import rbd_ldpc_pkg::*;
#(
    parameter rbd_cfg_t CFG = RBD_CFG_DEFAULT
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  rbd_ldpc_place_t                               place,
    input  rbd_ldpc_bundle_t                              bundle,
    // loader writes
    input  logic                                          load_valid,
    input  logic                                          load_slot,
    input  logic             [   COLUMN_W-1:0]            load_column,
    input  logic             [GROUP_LANES-1:0][APP_W-1:0] load_data,
    // hard decision reads, data three clocks after the request
    input  logic                                          out_read_valid,
    input  logic                                          out_read_slot,
    input  logic             [   COLUMN_W-1:0]            out_read_column,
    output logic             [GROUP_LANES-1:0][APP_W-1:0] out_data,
    output logic                                          out_error,
    // shifter network
    output logic             [GROUP_LANES-1:0][APP_W-1:0] forward_data,
    output logic             [    SHIFT_W-1:0]            forward_amount,
    input  logic             [GROUP_LANES-1:0][APP_W-1:0] forward_shifted,
    output logic             [GROUP_LANES-1:0][APP_W-1:0] back_data,
    output logic             [    SHIFT_W-1:0]            back_amount,
    input  logic             [GROUP_LANES-1:0][APP_W-1:0] back_shifted,
    // layer results and memory errors
    output logic                                          layer_valid,
    output logic                                          layer_parity_fail,
    output logic                                          layer_change,
    output logic                                          decode_error,
    output logic                                          event_valid,
    output rbd_mem_event_t                                event_data,
    output logic             [   MERGED_W-1:0]            event_merged
);

  localparam int WORD_DATA_W = 32;
  localparam int WORDS = GROUP_LANES * APP_W / WORD_DATA_W;
  localparam int WORD_CHECK_W = $clog2(WORD_DATA_W + $clog2(WORD_DATA_W) + 1) + 1;
  localparam int WORD_CODE_W = WORD_DATA_W + WORD_CHECK_W;
  localparam int APP_CODE_W = WORDS * WORD_CODE_W;
  localparam int MSG_CHECK_W = $clog2(CHECK_MSG_W + $clog2(CHECK_MSG_W) + 1) + 1;
  localparam int MSG_CODE_W = CHECK_MSG_W + MSG_CHECK_W;
  localparam int COLUMNS = 52;
  localparam int ROWS = 42;
  localparam int SYNDROME_W = 8;
  localparam int NORM_PRODUCT_W = MAG_W + 4;

  localparam int LANE_INDEX_W = 9;
  localparam logic [NORM_PRODUCT_W-1:0] NORM_LIMIT = NORM_PRODUCT_W'(unsigned'(NORM_MAX));
  localparam logic [LANE_INDEX_W-1:0] LANES_PER_GROUP = LANE_INDEX_W'(unsigned'(GROUP_LANES));

  typedef logic signed [APP_W-1:0] app_t;
  typedef logic signed [APP_W+1:0] wide_t;
  typedef logic signed [NORM_W:0] message_t;
  typedef logic [GROUP_LANES-1:0][APP_W-1:0] lanes_t;
  typedef app_t [GROUP_LANES-1:0] app_lanes_t;
  typedef logic [WORDS-1:0][WORD_DATA_W-1:0] words_t;
  typedef logic [GROUP_LANES*MSG_CODE_W-1:0] message_flat_t;
  typedef logic [GROUP_LANES-1:0][MSG_CODE_W-1:0] message_codes_t;

  typedef struct packed {
    logic old_sign;
    app_t q;
  } qentry_t;

  typedef struct packed {
    logic [NORM_W-1:0]     min1;
    logic [NORM_W-1:0]     min2;
    logic [POSITION_W-1:0] index;
    logic                  sign;
  } minimum_t;

  // ==========================================================================
  // Lane arithmetic
  // ==========================================================================

  function automatic app_t saturate(input wide_t value);
    if (value > wide_t'(APP_MAX)) return app_t'(APP_MAX);
    if (value < wide_t'(-APP_MAX)) return app_t'(-APP_MAX);
    return app_t'(value);
  endfunction

  function automatic logic is_negative(input app_t value);
    return value < app_t'(0);
  endfunction

  function automatic logic [NORM_W-1:0] normalize(input logic [MAG_W-1:0] magnitude,
                                                  input logic [NORM_FACTOR_W-1:0] factor);
    logic [               3:0] eighths;
    logic [NORM_PRODUCT_W-1:0] scaled;
    // The three-bit field codes eight eighths as zero
    eighths = (factor == '0) ? 4'd8 : {1'b0, factor};
    scaled  = (NORM_PRODUCT_W'(magnitude) * NORM_PRODUCT_W'(eighths)) >> 3;

    // A magnitude of 2 LSB or more keeps 1 LSB, so that low factors still pass
    // the check's sign. From 4/8 up the floor changes no value.
    if (scaled == '0 && magnitude > MAG_W'(unsigned'(1))) return NORM_W'(unsigned'(1));
    if (scaled > NORM_LIMIT) return NORM_LIMIT[NORM_W-1:0];
    return scaled[NORM_W-1:0];
  endfunction

  function automatic message_t old_message(input rbd_ldpc_check_t message,
                                           input logic [POSITION_W-1:0] position);
    logic [NORM_W-1:0] magnitude;
    logic              negative;
    magnitude = (position == message.index) ? message.min2 : message.min1;
    negative  = (^message.signs) ^ message.signs[position];
    return negative ? -$signed({1'b0, magnitude}) : $signed({1'b0, magnitude});
  endfunction

  // ==========================================================================
  // Active lanes
  // ==========================================================================

  logic [GROUP_LANES-1:0] lane_active;

  always_comb begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      lane_active[lane] = LANE_INDEX_W'(place.member) * LANES_PER_GROUP +
          LANE_INDEX_W'(unsigned'(lane)) < LANE_INDEX_W'(place.zc);
    end
  end

  // ==========================================================================
  // APP memories, one per slot
  // ==========================================================================

  rbd_ldpc_write_t                                   w0;
  rbd_ldpc_write_t                                   w1;
  rbd_ldpc_write_t                                   w2;
  rbd_ldpc_write_t                                   w3;
  logic            [ APP_CODE_W-1:0]                 w3_code;
  logic            [GROUP_LANES-1:0][     APP_W-1:0] w3_data;
  logic                                              w4_valid;
  logic            [   COLUMN_W-1:0]                 w4_column;
  logic            [GROUP_LANES-1:0][     APP_W-1:0] w4_data;
  logic                                              w5_valid;
  logic            [   COLUMN_W-1:0]                 w5_column;
  logic            [GROUP_LANES-1:0][     APP_W-1:0] w5_data;
  logic            [ APP_CODE_W-1:0]                 load_code;
  logic            [      SLOTS-1:0]                 app_wr_en;
  logic            [      SLOTS-1:0][  COLUMN_W-1:0] app_wr_addr;
  logic            [      SLOTS-1:0][APP_CODE_W-1:0] app_wr_data;
  logic            [      SLOTS-1:0]                 app_rd_en;
  logic            [      SLOTS-1:0][  COLUMN_W-1:0] app_rd_addr;
  logic            [      SLOTS-1:0][APP_CODE_W-1:0] app_rd_data;

  words_t                                            load_words;

  assign load_words = words_t'(load_data);

  for (genvar word = 0; word < WORDS; word++) begin : g_load_enc
    rbd_secded_enc #(
        .DATA_W(WORD_DATA_W)
    ) u_enc (
        .data(load_words[word]),
        .code(load_code[word*WORD_CODE_W+:WORD_CODE_W])
    );
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (load_valid && load_slot == slot[0]) begin
        app_wr_en[slot]   = 1'b1;
        app_wr_addr[slot] = load_column;
        app_wr_data[slot] = load_code;
      end else begin
        app_wr_en[slot]   = w3.valid && place.slot == slot[0];
        app_wr_addr[slot] = w3.column;
        app_wr_data[slot] = w3_code;
      end
      if (out_read_valid && out_read_slot == slot[0]) begin
        app_rd_en[slot]   = 1'b1;
        app_rd_addr[slot] = out_read_column;
      end else begin
        app_rd_en[slot]   = bundle.read.valid && place.slot == slot[0];
        app_rd_addr[slot] = bundle.read.column;
      end
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_app
    rbd_ram_2p #(
        .WIDTH       (APP_CODE_W),
        .DEPTH       (COLUMNS),
        .SIZE_LATENCY(1'b1)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (app_wr_en[slot]),
        .wr_addr(app_wr_addr[slot]),
        .wr_data(app_wr_data[slot]),
        .rd_en  (app_rd_en[slot]),
        .rd_addr(app_rd_addr[slot]),
        .rd_data(app_rd_data[slot])
    );
  end

  // ==========================================================================
  // Check message memory
  // ==========================================================================

  logic                       check_wr_en;
  logic           [ROW_W-1:0] check_wr_addr;
  message_flat_t              check_wr_data;
  message_flat_t              check_rd_flat;
  message_codes_t             check_rd_data;

  assign check_rd_data = message_codes_t'(check_rd_flat);

  rbd_ram_2p #(
      .WIDTH       (GROUP_LANES * MSG_CODE_W),
      .DEPTH       (ROWS),
      .SIZE_LATENCY(1'b1)
  ) u_check_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (check_wr_en),
      .wr_addr(check_wr_addr),
      .wr_data(check_wr_data),
      .rd_en  (bundle.read.valid && bundle.read.first && !bundle.read.fresh),
      .rd_addr(bundle.read.row),
      .rd_data(check_rd_flat)
  );

  // ==========================================================================
  // Read side, stage 1: error correction
  // ==========================================================================

  // The RAMs answer two clocks after the read, so the read waits in stage 0
  // and is corrected in stage 1
  rbd_ldpc_read_t                                      s0;
  rbd_ldpc_read_t                                      s1;
  rbd_ldpc_read_t                                      s2;
  rbd_ldpc_read_t                                      s3;
  rbd_ldpc_read_t                                      s4;
  logic            [                1:0]               out_pending;
  logic                                                out_slot_held;

  words_t                                              decode_words;
  lanes_t                                              decode_word;
  logic            [      WORDS-1:0]                   decode_single;
  logic            [      WORDS-1:0]                   decode_double;
  logic            [      WORDS-1:0][WORD_CHECK_W-1:0] decode_syndrome;
  words_t                                              output_words;
  lanes_t                                              output_word;
  logic            [      WORDS-1:0]                   output_single;
  logic            [      WORDS-1:0]                   output_double;
  logic            [      WORDS-1:0][WORD_CHECK_W-1:0] output_syndrome;
  rbd_ldpc_check_t [GROUP_LANES-1:0]                   check_word;
  logic            [GROUP_LANES-1:0]                   check_single;
  logic            [GROUP_LANES-1:0]                   check_double;
  logic            [GROUP_LANES-1:0][ MSG_CHECK_W-1:0] check_syndrome;

  for (genvar word = 0; word < WORDS; word++) begin : g_app_dec
    rbd_secded_dec #(
        .DATA_W(WORD_DATA_W)
    ) u_decode (
        .code        (app_rd_data[place.slot][word*WORD_CODE_W+:WORD_CODE_W]),
        .data        (decode_words[word]),
        .syndrome    (decode_syndrome[word]),
        .single_error(decode_single[word]),
        .double_error(decode_double[word])
    );

    rbd_secded_dec #(
        .DATA_W(WORD_DATA_W)
    ) u_output (
        .code        (app_rd_data[out_slot_held][word*WORD_CODE_W+:WORD_CODE_W]),
        .data        (output_words[word]),
        .syndrome    (output_syndrome[word]),
        .single_error(output_single[word]),
        .double_error(output_double[word])
    );
  end

  assign decode_word = lanes_t'(decode_words);
  assign output_word = lanes_t'(output_words);

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_check_dec
    rbd_secded_dec #(
        .DATA_W(CHECK_MSG_W)
    ) u_decode (
        .code        (check_rd_data[lane]),
        .data        (check_word[lane]),
        .syndrome    (check_syndrome[lane]),
        .single_error(check_single[lane]),
        .double_error(check_double[lane])
    );
  end

  lanes_t                            data2;
  app_lanes_t                        data3;
  rbd_ldpc_check_t [GROUP_LANES-1:0] old_word;
  message_t        [GROUP_LANES-1:0] old3;
  app_lanes_t                        q4;
  logic            [GROUP_LANES-1:0] old_sign4;
  logic                              check_read0;
  logic                              check_read1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0            <= '0;
      s1            <= '0;
      s2            <= '0;
      s3            <= '0;
      s4            <= '0;
      check_read0   <= 1'b0;
      check_read1   <= 1'b0;
      out_pending   <= '0;
      out_slot_held <= 1'b0;
    end else begin
      s0            <= bundle.flush ? '0 : bundle.read;
      s1            <= bundle.flush ? '0 : s0;
      s2            <= bundle.flush ? '0 : s1;
      s3            <= bundle.flush ? '0 : s2;
      s4            <= bundle.flush ? '0 : s3;
      check_read0   <= bundle.read.valid && bundle.read.first && !bundle.read.fresh;
      check_read1   <= check_read0;
      out_pending   <= {out_pending[0], out_read_valid};
      out_slot_held <= out_read_valid ? out_read_slot : out_slot_held;
    end
  end

  // A column is released for reading in the clock of its write step, three
  // clocks before its RAM write, so a read takes the data of a write still
  // in flight or written from the clock of the read on, the youngest first
  logic   forward_w2;
  logic   forward_w3;
  logic   forward_w4;
  logic   forward_w5;
  lanes_t read_word;

  assign forward_w2 = w2.valid && w2.column == s1.column;
  assign forward_w3 = w3.valid && w3.column == s1.column;
  assign forward_w4 = w4_valid && w4_column == s1.column;
  assign forward_w5 = w5_valid && w5_column == s1.column;

  always_comb begin
    if (forward_w2) read_word = back_shifted;
    else if (forward_w3) read_word = w3_data;
    else if (forward_w4) read_word = w4_data;
    else if (forward_w5) read_word = w5_data;
    else read_word = decode_word;
  end

  always_ff @(posedge clk) begin
    data2 <= read_word;
    if (s1.valid && s1.first) begin
      if (s1.fresh) old_word <= '0;
      else old_word <= check_word;
    end
    if (out_pending[1]) out_data <= output_word;
  end

  // ==========================================================================
  // Read side, stages 2 to 4: shift, subtract, minimum search
  // ==========================================================================

  assign forward_data   = data2;
  assign forward_amount = s2.shift;

  always_ff @(posedge clk) begin
    data3 <= app_lanes_t'(forward_shifted);
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      old3[lane] <= old_message(old_word[lane], s2.position);
    end
  end

  // Magnitudes are normalized here, ahead of the minimum search, to keep the
  // scaling off the write side. Scaling is monotonic, so the two least
  // normalized values are the normalized two least, and an index that moves
  // on a tie points between two equal minima.
  app_lanes_t                               q3;
  logic       [GROUP_LANES-1:0][NORM_W-1:0] magnitude4;

  always_comb begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      q3[lane] = saturate(wide_t'(data3[lane]) - wide_t'(old3[lane]));
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      app_t absolute;
      absolute = is_negative(q3[lane]) ? -q3[lane] : q3[lane];
      q4[lane]         <= q3[lane];
      magnitude4[lane] <= normalize(MAG_W'(unsigned'(absolute)), bundle.norm_factor);
      old_sign4[lane]  <= is_negative(data3[lane]);
    end
  end

  qentry_t  [      BANKS-1:0][ DEGREE_MAX-1:0][GROUP_LANES-1:0] qbank;
  minimum_t [GROUP_LANES-1:0]                                   running;
  minimum_t [GROUP_LANES-1:0]                                   running_next;
  minimum_t [      BANKS-1:0][GROUP_LANES-1:0]                  result;

  always_comb begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      logic [NORM_W-1:0] magnitude;
      logic              negative;
      negative  = is_negative(q4[lane]);
      magnitude = magnitude4[lane];
      if (s4.first) begin
        running_next[lane].min1  = magnitude;
        running_next[lane].min2  = normalize(MAG_W'(APP_MAX), bundle.norm_factor);
        running_next[lane].index = s4.position;
        running_next[lane].sign  = negative;
      end else begin
        running_next[lane]      = running[lane];
        running_next[lane].sign = running[lane].sign ^ negative;
        if (magnitude < running[lane].min1) begin
          running_next[lane].min1  = magnitude;
          running_next[lane].min2  = running[lane].min1;
          running_next[lane].index = s4.position;
        end else if (magnitude < running[lane].min2) begin
          running_next[lane].min2 = magnitude;
        end
      end
    end
  end

  // The q row is written through constant bank and position indices. A
  // variable index inside the lane loop made Yosys build a copy of the whole
  // bank for every lane, which stalled the synthesis of the decoder.
  qentry_t [GROUP_LANES-1:0] q_row4;

  always_comb begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      q_row4[lane] = '{old_sign: old_sign4[lane], q: q4[lane]};
    end
  end

  always_ff @(posedge clk) begin
    if (s4.valid) begin
      running <= running_next;
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int position = 0; position < DEGREE_MAX; position++) begin
          if (s4.bank == 1'(unsigned'(bank)) && s4.position == POSITION_W'(unsigned'(position))) begin
            qbank[bank][position] <= q_row4;
          end
        end
      end
      if (s4.last) result[s4.bank] <= running_next;
    end
  end

  // ==========================================================================
  // Write side, stage 0: new message magnitude and check word
  // ==========================================================================

  app_lanes_t                                    q1;
  logic            [GROUP_LANES-1:0][NORM_W-1:0] magnitude1;
  logic            [GROUP_LANES-1:0]             negative1;
  logic            [GROUP_LANES-1:0]             old_sign1;
  logic            [GROUP_LANES-1:0]             old_sign2;
  rbd_ldpc_check_t [GROUP_LANES-1:0]             message0;
  rbd_ldpc_check_t [GROUP_LANES-1:0]             message1;
  rbd_ldpc_check_t [GROUP_LANES-1:0]             message2;
  app_lanes_t                                    app2;

  assign w0 = bundle.write;

  // The first write step of a layer comes in the clock its last q value and
  // its minimum are registered, so both are taken from stage 4 directly
  minimum_t [GROUP_LANES-1:0]                  result_view;
  qentry_t  [ DEGREE_MAX-1:0][GROUP_LANES-1:0] qbank_view;

  always_comb begin
    result_view = result[w0.bank];
    qbank_view  = qbank[w0.bank];
    if (s4.valid && s4.bank == w0.bank) begin
      if (s4.last) result_view = running_next;
      for (int position = 0; position < DEGREE_MAX; position++) begin
        if (s4.position == POSITION_W'(unsigned'(position))) qbank_view[position] = q_row4;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      message0[lane].min1  = result_view[lane].min1;
      message0[lane].min2  = result_view[lane].min2;
      message0[lane].index = result_view[lane].index;
      for (int position = 0; position < DEGREE_MAX; position++) begin
        message0[lane].signs[position] = (unsigned'(position) < 32'(w0.degree)) &&
            is_negative(qbank_view[position][lane].q);
      end
    end
  end

  qentry_t [GROUP_LANES-1:0] q_row0;

  assign q_row0 = qbank_view[w0.position];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      qentry_t entry;
      entry = q_row0[lane];
      q1[lane] <= entry.q;
      old_sign1[lane] <= entry.old_sign;
      negative1[lane] <= result_view[lane].sign ^ is_negative(entry.q);
      magnitude1[lane] <= (w0.position == message0[lane].index) ? message0[lane].min2 :
          message0[lane].min1;
    end
    message1 <= message0;
  end

  // ==========================================================================
  // Write side, stages 1 to 3: update, shift back, write
  // ==========================================================================

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      message_t message;
      message = negative1[lane] ? -$signed({1'b0, magnitude1[lane]}) :
          $signed({1'b0, magnitude1[lane]});
      app2[lane] <= saturate(wide_t'(q1[lane]) + wide_t'(message));
    end
    old_sign2 <= old_sign1;
    message2  <= message1;
  end

  assign back_data   = lanes_t'(app2);
  assign back_amount = w2.shift;

  logic   [GROUP_LANES-1:0]                 parity;
  logic   [GROUP_LANES-1:0]                 change;
  logic   [GROUP_LANES-1:0]                 zero_seen;
  logic   [GROUP_LANES-1:0]                 zero_twice;
  logic   [GROUP_LANES-1:0]                 parity_next;
  logic   [GROUP_LANES-1:0]                 change_next;
  logic   [GROUP_LANES-1:0]                 zero_seen_next;
  logic   [GROUP_LANES-1:0]                 zero_twice_next;
  logic   [ APP_CODE_W-1:0]                 back_code;
  words_t                                   back_words;
  logic   [GROUP_LANES-1:0][MSG_CODE_W-1:0] message_code;

  // An APP of exactly zero reads as bit 0 in the parity. Two zero APPs in one
  // check could both flip without breaking it, so that check counts as
  // unsatisfied. This also keeps a block of zero LLRs from stopping as the
  // all-zero codeword.
  always_comb begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      logic decision;
      logic zero;
      logic seen;
      decision              = is_negative(app2[lane]);
      zero                  = app2[lane] == app_t'(0);
      seen                  = !w2.first && zero_seen[lane];
      parity_next[lane]     = (w2.first ? 1'b0 : parity[lane]) ^ decision;
      change_next[lane]     = (w2.first ? 1'b0 : change[lane]) | (decision != old_sign2[lane]);
      zero_seen_next[lane]  = seen | zero;
      zero_twice_next[lane] = (!w2.first && zero_twice[lane]) | (seen && zero);
    end
  end

  assign back_words = words_t'(back_shifted);

  for (genvar word = 0; word < WORDS; word++) begin : g_back_enc
    rbd_secded_enc #(
        .DATA_W(WORD_DATA_W)
    ) u_enc (
        .data(back_words[word]),
        .code(back_code[word*WORD_CODE_W+:WORD_CODE_W])
    );
  end

  for (genvar lane = 0; lane < GROUP_LANES; lane++) begin : g_message_enc
    rbd_secded_enc #(
        .DATA_W(CHECK_MSG_W)
    ) u_enc (
        .data(message2[lane]),
        .code(message_code[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1                <= '0;
      w2                <= '0;
      w3                <= '0;
      w4_valid          <= 1'b0;
      w5_valid          <= 1'b0;
      layer_valid       <= 1'b0;
      layer_parity_fail <= 1'b0;
      layer_change      <= 1'b0;
      check_wr_en       <= 1'b0;
    end else begin
      w1                <= bundle.flush ? '0 : w0;
      w2                <= bundle.flush ? '0 : w1;
      w3                <= bundle.flush ? '0 : w2;
      w4_valid          <= w3.valid;
      w5_valid          <= w4_valid;
      layer_valid       <= w2.valid && w2.last && !bundle.flush;
      layer_parity_fail <= |((parity_next | zero_twice_next) & lane_active);
      layer_change      <= |(change_next & lane_active);
      check_wr_en       <= w2.valid && w2.first && !bundle.flush;
    end
  end

  always_ff @(posedge clk) begin
    if (w2.valid) begin
      parity     <= parity_next;
      change     <= change_next;
      zero_seen  <= zero_seen_next;
      zero_twice <= zero_twice_next;
    end
    w3_code       <= back_code;
    w3_data       <= back_shifted;
    w4_column     <= w3.column;
    w4_data       <= w3_data;
    w5_column     <= w4_column;
    w5_data       <= w4_data;
    check_wr_data <= message_flat_t'(message_code);
    check_wr_addr <= w2.row;
  end

  // ==========================================================================
  // Memory errors
  // ==========================================================================

  logic decode_check;
  logic output_check;
  logic app_bad;
  logic check_bad;
  logic output_bad;

  assign decode_check = s1.valid && !forward_w2 && !forward_w3 && !forward_w4 && !forward_w5;
  assign output_check = out_pending[1];
  assign app_bad      = decode_check && |decode_double;
  assign check_bad    = check_read1 && |check_double;
  assign output_bad   = output_check && |output_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_error <= 1'b0;
      out_error    <= 1'b0;
    end else begin
      decode_error <= (app_bad || check_bad) && !bundle.flush;
      out_error    <= output_bad;
    end
  end

  // Flags and syndromes are registered straight after the SECDED decode and
  // the event is formed a clock later, because the macro read leaves no time
  // for the syndrome selection. The job tag is taken one clock later too.
  localparam logic [15:0] EVENT_APP = 16'd1;
  localparam logic [15:0] EVENT_CHECK = 16'd2;
  localparam logic [15:0] EVENT_OUTPUT = 16'd3;

  logic [      WORDS-1:0]                   app_single_held;
  logic [      WORDS-1:0]                   app_double_held;
  logic [      WORDS-1:0][WORD_CHECK_W-1:0] app_syndrome_held;
  logic [GROUP_LANES-1:0]                   check_single_held;
  logic [GROUP_LANES-1:0]                   check_double_held;
  logic [GROUP_LANES-1:0][ MSG_CHECK_W-1:0] check_syndrome_held;
  logic [      WORDS-1:0]                   output_single_held;
  logic [      WORDS-1:0]                   output_double_held;
  logic [      WORDS-1:0][WORD_CHECK_W-1:0] output_syndrome_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app_single_held    <= '0;
      app_double_held    <= '0;
      check_single_held  <= '0;
      check_double_held  <= '0;
      output_single_held <= '0;
      output_double_held <= '0;
    end else begin
      app_single_held    <= decode_check ? decode_single : '0;
      app_double_held    <= decode_check ? decode_double : '0;
      check_single_held  <= check_read1 ? check_single : '0;
      check_double_held  <= check_read1 ? check_double : '0;
      output_single_held <= output_check ? output_single : '0;
      output_double_held <= output_check ? output_double : '0;
    end
  end

  always_ff @(posedge clk) begin
    app_syndrome_held    <= decode_syndrome;
    check_syndrome_held  <= check_syndrome;
    output_syndrome_held <= output_syndrome;
  end

  // Event from the held flags
  logic                  app_error;
  logic                  check_error;
  logic                  output_error;
  logic                  any_uncorrectable;
  logic [          15:0] event_address;
  logic [SYNDROME_W-1:0] event_syndrome;

  assign app_error = |(app_single_held | app_double_held);
  assign check_error = |(check_single_held | check_double_held);
  assign output_error = |(output_single_held | output_double_held);

  // Bad words of the clock's three reads
  logic [MERGED_W:0] bad_words;

  always_comb begin
    bad_words = '0;
    for (int word = 0; word < WORDS; word++) begin
      bad_words += (MERGED_W + 1)'(app_single_held[word] || app_double_held[word]);
      bad_words += (MERGED_W + 1)'(output_single_held[word] || output_double_held[word]);
    end
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      bad_words += (MERGED_W + 1)'(check_single_held[lane] || check_double_held[lane]);
    end
  end

  assign any_uncorrectable = |app_double_held || |check_double_held || |output_double_held;

  always_comb begin
    event_address  = '0;
    event_syndrome = '0;
    for (int word = WORDS - 1; word >= 0; word--) begin
      if (output_single_held[word] || output_double_held[word]) begin
        event_address  = EVENT_OUTPUT;
        event_syndrome = SYNDROME_W'(output_syndrome_held[word]);
      end
    end
    for (int lane = GROUP_LANES - 1; lane >= 0; lane--) begin
      if (check_single_held[lane] || check_double_held[lane]) begin
        event_address  = EVENT_CHECK;
        event_syndrome = SYNDROME_W'(check_syndrome_held[lane]);
      end
    end
    for (int word = WORDS - 1; word >= 0; word--) begin
      if (app_single_held[word] || app_double_held[word]) begin
        event_address  = EVENT_APP;
        event_syndrome = SYNDROME_W'(app_syndrome_held[word]);
      end
    end
  end

  // Every bad word of the clock but the one in the event is reported as
  // merged, so that it can be counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid  <= 1'b0;
      event_data   <= '0;
      event_merged <= '0;
    end else begin
      event_valid <= app_error || check_error || output_error;
      event_data <= '{
          mem: MEM_DECODER,
          uncorrectable: any_uncorrectable,
          address: event_address,
          syndrome: event_syndrome,
          tag: '0
      };
      event_merged <= bad_words == '0 ? '0 : MERGED_W'(bad_words - 1'b1);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(bad_words) <= unsigned'(GROUP_READ_WORDS));
  assert property (@(posedge clk) disable iff (!rst_n) !event_valid |-> event_merged == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_valid && w3.valid && load_slot == place.slot));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_read_valid && bundle.read.valid && out_read_slot == place.slot));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(check_wr_en && bundle.read.valid && bundle.read.first && !bundle.read.fresh &&
        check_wr_addr == bundle.read.row));
  assert property (@(posedge clk) disable iff (!rst_n)
      bundle.read.valid |-> 32'(bundle.read.position) < unsigned'(DEGREE_MAX));
  assert property (@(posedge clk) disable iff (!rst_n)
      s4.valid && w0.valid && s4.bank == w0.bank |-> s4.last && w0.first);

  // Zero count of every lane over the write steps of a layer
  int unsigned            zero_count          [GROUP_LANES];
  int unsigned            zero_count_next     [GROUP_LANES];
  logic [GROUP_LANES-1:0] zero_twice_reference;

  always_comb begin
    for (int lane = 0; lane < GROUP_LANES; lane++) begin
      zero_count_next[lane] = (w2.first ? 0 : zero_count[lane]) + 32'(app2[lane] == app_t'(0));
      zero_twice_reference[lane] = zero_count_next[lane] >= 2;
    end
  end

  always_ff @(posedge clk) begin
    if (w2.valid) zero_count <= zero_count_next;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      w2.valid |-> ((zero_twice_next ^ zero_twice_reference) & lane_active) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      w2.valid && w2.last && !bundle.flush |=>
      layer_parity_fail == $past(|((parity_next | zero_twice_reference) & lane_active)));
`endif

endmodule
