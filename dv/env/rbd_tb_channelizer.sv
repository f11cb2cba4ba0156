// ============================================================================
// rbd_tb_channelizer.sv : time-multiplexed carrier sample source
// ============================================================================

module rbd_tb_channelizer
  import rbd_env_pkg::*;
(
    input  logic        clk,
    input  logic        enable,
    input  int          slot_number,
    input  int          slot_phase,
    output logic        s_axis_tvalid,
    input  logic        s_axis_tready,
    output logic [23:0] s_axis_tdata,
    output logic [ 3:0] s_axis_tuser
);

  // ==========================================================================
  // Carrier streams
  // ==========================================================================

  // Carrier c sends sample n of a slot at clock c + n * period of that slot.
  // Samples of carriers at different rates can fall in one clock. They wait
  // in the pending queue, which drains because the aggregate is at most one
  // sample per clock.
  localparam int CARRIERS = 16;
  localparam int PERIOD_MIN = 16;

  int            period           [CARRIERS];
  int            slot_samples     [CARRIERS];
  int            stream_length    [CARRIERS];
  logic   [23:0] stream           [CARRIERS] [$];
  int            slot_clocks;
  int            slots;
  int            superframe_slots;
  longint        stall_clocks = 0;
  longint        sent_samples = 0;
  int            deepest_queue = 0;

  typedef struct packed {
    logic [3:0]  carrier;
    logic [23:0] data;
  } sample_t;

  sample_t pending[$];

  function automatic void load(string dir);
    int fd;
    int count;
    int carrier;
    int symbols;
    int length;
    int value;
    real load;

    foreach (period[c]) begin
      period[c]        = 0;
      slot_samples[c]  = 0;
      stream_length[c] = 0;
      stream[c].delete();
    end

    fd = $fopen({dir, "/carriers.txt"}, "r");
    if (fd == 0) $fatal(1, "carriers.txt missing");
    if ($fscanf(fd, "%d %d %d", slot_clocks, slots, superframe_slots) != 3)
      $fatal(1, "carriers.txt: bad header");
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "carriers.txt: bad count");
    load = 0.0;
    for (int n = 0; n < count; n++) begin
      if ($fscanf(fd, "%d %d %d", carrier, value, symbols) != 3)
        $fatal(1, "carriers.txt: bad carrier line");
      if (value < PERIOD_MIN) $fatal(1, "carrier %0d: period %0d", carrier, value);
      if (slot_clocks % value != 0) $fatal(1, "carrier %0d: period %0d splits a slot", carrier, value);
      period[carrier]       = value;
      slot_samples[carrier] = 2 * symbols;
      load += 1.0 / value;
    end
    $fclose(fd);
    if (load > 1.0) $fatal(1, "carriers.txt: %.3f samples per clock", load);

    foreach (period[c]) begin
      if (period[c] == 0) continue;
      fd = $fopen($sformatf("%s/carrier_%0d.txt", dir, c), "r");
      if (fd == 0) $fatal(1, "carrier_%0d.txt missing", c);
      if ($fscanf(fd, "%d", length) != 1) $fatal(1, "carrier_%0d.txt: bad count", c);
      for (int n = 0; n < length; n++) begin
        if ($fscanf(fd, "%h", value) != 1) $fatal(1, "carrier_%0d.txt: short", c);
        stream[c].push_back(value[23:0]);
      end
      stream_length[c] = length;
      $fclose(fd);
    end
  endfunction

  function automatic void flush();
    pending.delete();
  endfunction

  function automatic void inject(int carrier, logic [23:0] data);
    sample_t sample;
    sample.carrier = 4'(carrier);
    sample.data    = data;
    pending.push_back(sample);
  endfunction

  // Clock of carrier sample `index`, counted from the first slot boundary
  function automatic longint sample_clock(int carrier, longint index);
    longint slot = index / slot_samples[carrier];
    longint position = index % slot_samples[carrier];
    return slot * slot_clocks + carrier + position * period[carrier];
  endfunction

  // ==========================================================================
  // Sample schedule
  // ==========================================================================

  initial begin
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
    foreach (period[c]) period[c] = 0;
  end

  always @(posedge clk) begin
    sample_t sample;
    int      index;

    // Samples due in this clock
    if (enable && slot_number >= 0) begin
      foreach (period[c]) begin
        if (period[c] == 0 || slot_phase < c || (slot_phase - c) % period[c] != 0) continue;
        index = slot_number * slot_samples[c] + (slot_phase - c) / period[c];
        if (index < stream_length[c]) begin
          sample.carrier = 4'(c);
          sample.data    = stream[c][index];
          pending.push_back(sample);
        end
      end
    end

    // Handshake
    if (s_axis_tvalid && s_axis_tready) begin
      void'(pending.pop_front());
      sent_samples++;
    end else if (s_axis_tvalid) begin
      stall_clocks++;
    end
    if (pending.size() > deepest_queue) deepest_queue = pending.size();
    s_axis_tvalid <= pending.size() != 0;
    s_axis_tdata  <= pending.size() != 0 ? pending[0].data : 24'h0;
    s_axis_tuser  <= pending.size() != 0 ? pending[0].carrier : 4'h0;
  end

endmodule
