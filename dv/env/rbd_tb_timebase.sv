// ============================================================================
// rbd_tb_timebase.sv : slot counter and superframe pulse source
// ============================================================================

module rbd_tb_timebase (
    input  logic        clk,
    input  logic        run,
    input  int          slot_clocks,
    input  int          superframe_slots,
    input  logic [31:0] first_slot,
    output logic [31:0] slot_count,
    output logic        sf_pulse,
    output logic        slot_start,
    output int          slot_number,
    output int          slot_phase
);

  // The counter sits one below the first slot until run, so the first
  // slot boundary is seen in the clock after run rises. Dropping run
  // returns it there, so that a run after a reset repeats the first.
  logic started = 1'b0;

  initial begin
    slot_count  = 32'd0;
    sf_pulse    = 1'b0;
    slot_start  = 1'b0;
    slot_number = -1;
    slot_phase  = 0;
  end

  always @(posedge clk) begin
    sf_pulse   <= 1'b0;
    slot_start <= 1'b0;
    if (!started) begin
      slot_count <= first_slot - 32'd1;
      if (run) begin
        started     <= 1'b1;
        slot_count  <= first_slot;
        sf_pulse    <= 1'b1;
        slot_start  <= 1'b1;
        slot_number <= 0;
        slot_phase  <= 0;
      end
    end else if (!run) begin
      started     <= 1'b0;
      slot_count  <= first_slot - 32'd1;
      slot_number <= -1;
      slot_phase  <= 0;
    end else if (slot_phase == slot_clocks - 1) begin
      slot_count  <= slot_count + 32'd1;
      slot_start  <= 1'b1;
      sf_pulse    <= ((slot_number + 1) % superframe_slots) == 0;
      slot_number <= slot_number + 1;
      slot_phase  <= 0;
    end else begin
      slot_phase <= slot_phase + 1;
    end
  end

endmodule
