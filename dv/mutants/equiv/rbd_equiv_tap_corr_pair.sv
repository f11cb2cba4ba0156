// ============================================================================
// rbd_equiv_tap_corr_pair.sv : tap correlator and its M66 mutant on one taps state
// ============================================================================

module rbd_equiv_tap_corr_pair (
    input logic         clk,
    input logic         rst_n,
    input logic         go,
    input logic         load,
    input logic [ 23:0] freq,
    input logic [791:0] load_even_re,
    input logic [791:0] load_even_im,
    input logic [779:0] load_odd_re,
    input logic [779:0] load_odd_im
);

  // ==========================================================================
  // Taps state
  // ==========================================================================

  // The estimator's taps state with its take and leave conditions free, and
  // its idle and full states merged so that set-up may follow a run at once.
  // The window load is free as well, because both copies take it alike.
  // rbd_equiv_est_taps.sv checks that the estimator keeps to this model.
  logic setup;
  logic run;
  logic gold_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup <= 1'b0;
      run   <= 1'b0;
    end else if (setup) begin
      setup <= 1'b0;
      run   <= 1'b1;
    end else if (run) begin
      run <= !gold_done;
    end else begin
      setup <= go;
    end
  end

  // ==========================================================================
  // Copies
  // ==========================================================================

  // The check's script flattens each copy and brings these registers out
  // as ports

  // Original
  logic         gold_rot_in_valid;
  logic         gold_rot_out_valid;
  logic         gold_busy;
  logic [159:0] gold_tap_re;
  logic [159:0] gold_tap_im;
  logic [  6:0] gold_issued;
  logic [ 23:0] gold_angle;
  logic [ 15:0] gold_in_angle;
  logic         gold_primed;
  logic [  5:0] gold_received;
  logic         gold_t1_valid;
  logic         gold_t2_valid;
  logic         gold_t1_last;
  logic         gold_t2_last;
  logic [791:0] gold_even_re;
  logic [791:0] gold_even_im;
  logic [779:0] gold_odd_re;
  logic [779:0] gold_odd_im;
  logic [  9:0] gold_valid_pipe;
  logic         gold_product_valid;
  logic [249:0] gold_x_pipe;
  logic [249:0] gold_y_pipe;
  logic [206:0] gold_z_pipe;
  logic [ 34:0] gold_x_high;
  logic [ 34:0] gold_y_high;
  logic [ 34:0] gold_x_low;
  logic [ 34:0] gold_y_low;
  logic [ 15:0] gold_out_x;
  logic [ 15:0] gold_out_y;
  logic [ 11:0] gold_t1_re;
  logic [ 12:0] gold_t1_sum;
  logic [ 12:0] gold_t1_difference;
  logic [ 59:0] gold_t1_sample_re;
  logic [ 59:0] gold_t1_sample_im;
  logic [124:0] gold_t2_re;
  logic [124:0] gold_t2_im;

  rbd_equiv_tap_corr_gold u_gold (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .load                     (load),
      .setup                    (setup),
      .run                      (run),
      .freq                     (freq),
      .load_even_re             (load_even_re),
      .load_even_im             (load_even_im),
      .load_odd_re              (load_odd_re),
      .load_odd_im              (load_odd_im),
      .rot_in_valid             (gold_rot_in_valid),
      .rot_out_valid            (gold_rot_out_valid),
      .done                     (gold_done),
      .busy                     (gold_busy),
      .tap_re                   (gold_tap_re),
      .tap_im                   (gold_tap_im),
      .rot_issued               (gold_issued),
      .rot_angle                (gold_angle),
      .rot_in_angle             (gold_in_angle),
      .rot_primed               (gold_primed),
      .rot_received             (gold_received),
      .t1_valid                 (gold_t1_valid),
      .t2_valid                 (gold_t2_valid),
      .t1_last                  (gold_t1_last),
      .t2_last                  (gold_t2_last),
      .even_re                  (gold_even_re),
      .even_im                  (gold_even_im),
      .odd_re                   (gold_odd_re),
      .odd_im                   (gold_odd_im),
      .\u_rotate.valid_pipe     (gold_valid_pipe),
      .\u_rotate.product_valid  (gold_product_valid),
      .\u_rotate.x_pipe         (gold_x_pipe),
      .\u_rotate.y_pipe         (gold_y_pipe),
      .\u_rotate.z_pipe         (gold_z_pipe),
      .\u_rotate.x_high         (gold_x_high),
      .\u_rotate.y_high         (gold_y_high),
      .\u_rotate.x_low          (gold_x_low),
      .\u_rotate.y_low          (gold_y_low),
      .rot_out_x                (gold_out_x),
      .rot_out_y                (gold_out_y),
      .t1_re                    (gold_t1_re),
      .t1_sum                   (gold_t1_sum),
      .t1_difference            (gold_t1_difference),
      .\t1_sample_re[0]         (gold_t1_sample_re[0+:12]),
      .\t1_sample_re[1]         (gold_t1_sample_re[12+:12]),
      .\t1_sample_re[2]         (gold_t1_sample_re[24+:12]),
      .\t1_sample_re[3]         (gold_t1_sample_re[36+:12]),
      .\t1_sample_re[4]         (gold_t1_sample_re[48+:12]),
      .\t1_sample_im[0]         (gold_t1_sample_im[0+:12]),
      .\t1_sample_im[1]         (gold_t1_sample_im[12+:12]),
      .\t1_sample_im[2]         (gold_t1_sample_im[24+:12]),
      .\t1_sample_im[3]         (gold_t1_sample_im[36+:12]),
      .\t1_sample_im[4]         (gold_t1_sample_im[48+:12]),
      .\t2_re[0]                (gold_t2_re[0+:25]),
      .\t2_re[1]                (gold_t2_re[25+:25]),
      .\t2_re[2]                (gold_t2_re[50+:25]),
      .\t2_re[3]                (gold_t2_re[75+:25]),
      .\t2_re[4]                (gold_t2_re[100+:25]),
      .\t2_im[0]                (gold_t2_im[0+:25]),
      .\t2_im[1]                (gold_t2_im[25+:25]),
      .\t2_im[2]                (gold_t2_im[50+:25]),
      .\t2_im[3]                (gold_t2_im[75+:25]),
      .\t2_im[4]                (gold_t2_im[100+:25])
  );

  // Mutant
  logic         gate_rot_in_valid;
  logic         gate_rot_out_valid;
  logic         gate_done;
  logic         gate_busy;
  logic [159:0] gate_tap_re;
  logic [159:0] gate_tap_im;
  logic [  6:0] gate_issued;
  logic [ 23:0] gate_angle;
  logic [ 15:0] gate_in_angle;
  logic         gate_primed;
  logic [  5:0] gate_received;
  logic         gate_t1_valid;
  logic         gate_t2_valid;
  logic         gate_t1_last;
  logic         gate_t2_last;
  logic [791:0] gate_even_re;
  logic [791:0] gate_even_im;
  logic [779:0] gate_odd_re;
  logic [779:0] gate_odd_im;
  logic [  9:0] gate_valid_pipe;
  logic         gate_product_valid;
  logic [249:0] gate_x_pipe;
  logic [249:0] gate_y_pipe;
  logic [206:0] gate_z_pipe;
  logic [ 34:0] gate_x_high;
  logic [ 34:0] gate_y_high;
  logic [ 34:0] gate_x_low;
  logic [ 34:0] gate_y_low;
  logic [ 15:0] gate_out_x;
  logic [ 15:0] gate_out_y;
  logic [ 11:0] gate_t1_re;
  logic [ 12:0] gate_t1_sum;
  logic [ 12:0] gate_t1_difference;
  logic [ 59:0] gate_t1_sample_re;
  logic [ 59:0] gate_t1_sample_im;
  logic [124:0] gate_t2_re;
  logic [124:0] gate_t2_im;

  rbd_equiv_tap_corr_gate u_gate (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .load                     (load),
      .setup                    (setup),
      .run                      (run),
      .freq                     (freq),
      .load_even_re             (load_even_re),
      .load_even_im             (load_even_im),
      .load_odd_re              (load_odd_re),
      .load_odd_im              (load_odd_im),
      .rot_in_valid             (gate_rot_in_valid),
      .rot_out_valid            (gate_rot_out_valid),
      .done                     (gate_done),
      .busy                     (gate_busy),
      .tap_re                   (gate_tap_re),
      .tap_im                   (gate_tap_im),
      .rot_issued               (gate_issued),
      .rot_angle                (gate_angle),
      .rot_in_angle             (gate_in_angle),
      .rot_primed               (gate_primed),
      .rot_received             (gate_received),
      .t1_valid                 (gate_t1_valid),
      .t2_valid                 (gate_t2_valid),
      .t1_last                  (gate_t1_last),
      .t2_last                  (gate_t2_last),
      .even_re                  (gate_even_re),
      .even_im                  (gate_even_im),
      .odd_re                   (gate_odd_re),
      .odd_im                   (gate_odd_im),
      .\u_rotate.valid_pipe     (gate_valid_pipe),
      .\u_rotate.product_valid  (gate_product_valid),
      .\u_rotate.x_pipe         (gate_x_pipe),
      .\u_rotate.y_pipe         (gate_y_pipe),
      .\u_rotate.z_pipe         (gate_z_pipe),
      .\u_rotate.x_high         (gate_x_high),
      .\u_rotate.y_high         (gate_y_high),
      .\u_rotate.x_low          (gate_x_low),
      .\u_rotate.y_low          (gate_y_low),
      .rot_out_x                (gate_out_x),
      .rot_out_y                (gate_out_y),
      .t1_re                    (gate_t1_re),
      .t1_sum                   (gate_t1_sum),
      .t1_difference            (gate_t1_difference),
      .\t1_sample_re[0]         (gate_t1_sample_re[0+:12]),
      .\t1_sample_re[1]         (gate_t1_sample_re[12+:12]),
      .\t1_sample_re[2]         (gate_t1_sample_re[24+:12]),
      .\t1_sample_re[3]         (gate_t1_sample_re[36+:12]),
      .\t1_sample_re[4]         (gate_t1_sample_re[48+:12]),
      .\t1_sample_im[0]         (gate_t1_sample_im[0+:12]),
      .\t1_sample_im[1]         (gate_t1_sample_im[12+:12]),
      .\t1_sample_im[2]         (gate_t1_sample_im[24+:12]),
      .\t1_sample_im[3]         (gate_t1_sample_im[36+:12]),
      .\t1_sample_im[4]         (gate_t1_sample_im[48+:12]),
      .\t2_re[0]                (gate_t2_re[0+:25]),
      .\t2_re[1]                (gate_t2_re[25+:25]),
      .\t2_re[2]                (gate_t2_re[50+:25]),
      .\t2_re[3]                (gate_t2_re[75+:25]),
      .\t2_re[4]                (gate_t2_re[100+:25]),
      .\t2_im[0]                (gate_t2_im[0+:25]),
      .\t2_im[1]                (gate_t2_im[25+:25]),
      .\t2_im[2]                (gate_t2_im[50+:25]),
      .\t2_im[3]                (gate_t2_im[75+:25]),
      .\t2_im[4]                (gate_t2_im[100+:25])
  );

  // ==========================================================================
  // Phasor ages
  // ==========================================================================

  // In a run the mutant's count goes on by one a clock after the last of the
  // 64 phasors, so it gives the run's age. Position p of the valid chain
  // (issue, 10 CORDIC registers, gain product, output, two correlation
  // stages) then holds phasor age - p, which is a phasor from 1 to 64.
  localparam int CHAIN = 15;
  localparam int PHASORS = 64;
  localparam int RECEIVED_AT = 13;
  localparam int LAST_AGE = PHASORS + CHAIN;

  logic [      6:0] age;
  logic [CHAIN-1:0] chain;
  logic [CHAIN-1:0] chain_expected;
  logic [      6:0] received_expected;

  assign age   = gate_issued;
  assign chain = {
    gold_t2_valid, gold_t1_valid, gold_rot_out_valid, gold_product_valid, gold_valid_pipe,
    gold_rot_in_valid
  };

  always_comb begin
    for (int p = 0; p < CHAIN; p++) chain_expected[p] = int'(age) > p && int'(age) - p <= PHASORS;
    if (int'(age) < RECEIVED_AT) received_expected = '0;
    else if (int'(age) - RECEIVED_AT > PHASORS) received_expected = 7'(PHASORS);
    else received_expected = 7'(int'(age) - RECEIVED_AT);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Every property is proved in a task of its own, on the assumption that
  // all of them held in the clock before. A property also assumes those of a
  // lower rank in the same clock, which the solver needs for the CORDIC
  // stages, the gain and the second correlation stage. A check of all of
  // them at once does not finish.
  localparam int P_OUTPUTS = 0;
  localparam int P_STATE = 1;
  localparam int P_CONTROL = 2;
  localparam int P_ISSUE = 3;
  localparam int P_ROTATED = 4;
  localparam int P_PHASOR = 5;
  localparam int P_GAIN = 6;
  localparam int P_TERMS = 7;
  localparam int P_STAGE = 8;
  localparam int STAGES = 10;
  localparam int PROPERTIES = P_STAGE + STAGES;

  localparam logic [2*PROPERTIES-1:0] RANKS = {{STAGES{2'd1}}, 2'd2, 2'd1, {6{2'd0}}};

`ifndef RBD_EQUIV_GOAL
  `define RBD_EQUIV_GOAL 0
`endif
  localparam int GOAL = `RBD_EQUIV_GOAL;

  logic [PROPERTIES-1:0] holds;
  logic [PROPERTIES-1:0] held;

  // Outputs and the registers that never differ
  assign holds[P_OUTPUTS] = gold_rot_in_valid == gate_rot_in_valid &&
      gold_rot_out_valid == gate_rot_out_valid && gold_done == gate_done &&
      gold_busy == gate_busy && gold_tap_re == gate_tap_re && gold_tap_im == gate_tap_im;

  assign holds[P_STATE] = gold_primed == gate_primed && gold_received == gate_received &&
      gold_t1_valid == gate_t1_valid && gold_t2_valid == gate_t2_valid &&
      gold_t1_last == gate_t1_last && gold_t2_last == gate_t2_last &&
      gold_valid_pipe == gate_valid_pipe && gold_product_valid == gate_product_valid &&
      gold_even_re == gate_even_re && gold_even_im == gate_even_im &&
      gold_odd_re == gate_odd_re && gold_odd_im == gate_odd_im &&
      gold_t1_sample_re == gate_t1_sample_re && gold_t1_sample_im == gate_t1_sample_im;

  // Counts, valid chain and end of run against the age
  always_comb begin
    holds[P_CONTROL] = !(setup && run);
    if (!run && (chain != '0 || gold_done)) holds[P_CONTROL] = 1'b0;
    if (run && !gold_primed &&
        (gold_issued != '0 || gate_issued != '0 || chain != '0 || gold_received != '0))
      holds[P_CONTROL] = 1'b0;
    if (run && gold_primed) begin
      if (int'(age) > LAST_AGE) holds[P_CONTROL] = 1'b0;
      if (gold_issued != (age < 7'(PHASORS) ? age : 7'(PHASORS))) holds[P_CONTROL] = 1'b0;
      if (chain != chain_expected) holds[P_CONTROL] = 1'b0;
      if (gold_received != received_expected[5:0]) holds[P_CONTROL] = 1'b0;
      if (gold_done != (int'(age) == LAST_AGE)) holds[P_CONTROL] = 1'b0;
      if (int'(age) <= PHASORS && gold_angle != gate_angle) holds[P_CONTROL] = 1'b0;
    end
    if (gold_t1_valid && gold_t1_last != (int'(age) == LAST_AGE - 2)) holds[P_CONTROL] = 1'b0;
    if (gold_t2_valid && gold_t2_last != (int'(age) == LAST_AGE - 1)) holds[P_CONTROL] = 1'b0;
  end

  // Data that differ only where no phasor is
  assign holds[P_ISSUE] = !gold_rot_in_valid || gold_in_angle == gate_in_angle;
  // Nothing reads the top bit of a rotated phasor, so the flattening removes
  // its register and the bit is left out
  assign holds[P_ROTATED] = !gold_rot_out_valid ||
      (gold_out_x[14:0] == gate_out_x[14:0] && gold_out_y[14:0] == gate_out_y[14:0]);
  assign holds[P_PHASOR] = !gold_t1_valid || (gold_t1_re == gate_t1_re &&
      gold_t1_sum == gate_t1_sum && gold_t1_difference == gate_t1_difference);
  assign holds[P_GAIN] = !gold_product_valid || (gold_x_high == gate_x_high &&
      gold_y_high == gate_y_high && gold_x_low == gate_x_low && gold_y_low == gate_y_low);
  assign holds[P_TERMS] = !gold_t2_valid || (gold_t2_re == gate_t2_re && gold_t2_im == gate_t2_im);

  // The last CORDIC stage has no angle
  always_comb begin
    for (int s = 0; s < STAGES; s++) begin
      holds[P_STAGE+s] = !gold_valid_pipe[s] ||
          (gold_x_pipe[s*25+:25] == gate_x_pipe[s*25+:25] &&
           gold_y_pipe[s*25+:25] == gate_y_pipe[s*25+:25]);
    end
    for (int s = 0; s < STAGES - 1; s++) begin
      if (gold_valid_pipe[s] && gold_z_pipe[s*23+:23] != gate_z_pipe[s*23+:23])
        holds[P_STAGE+s] = 1'b0;
    end
  end

  always_ff @(posedge clk) held <= holds;

  // Both copies leave reset in the same state, register by register
  always @(*) begin
    if ($initstate) begin
      assume (!rst_n);
      assume (gold_tap_re == gate_tap_re && gold_tap_im == gate_tap_im);
      assume (gold_received == gate_received && gold_primed == gate_primed);
      assume (gold_t1_last == gate_t1_last && gold_t2_last == gate_t2_last);
      assume (gold_issued == gate_issued && gold_angle == gate_angle);
      assume (gold_even_re == gate_even_re && gold_even_im == gate_even_im);
      assume (gold_odd_re == gate_odd_re && gold_odd_im == gate_odd_im);
      assume (gold_t1_sample_re == gate_t1_sample_re && gold_t1_sample_im == gate_t1_sample_im);
    end else begin
      assume (&held);
    end
    for (int j = 0; j < PROPERTIES; j++) if (RANKS[2*j+:2] < RANKS[2*GOAL+:2]) assume (holds[j]);
    assert (holds[GOAL]);
  end

endmodule
