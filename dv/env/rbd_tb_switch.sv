// ============================================================================
// rbd_tb_switch.sv : packet switch sink with programmable backpressure
// ============================================================================

module rbd_tb_switch
  import rbd_env_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  int            ready_percent,
    input  longint        clock,
    input  logic          m_axis_tvalid,
    output logic          m_axis_tready,
    input  logic   [63:0] m_axis_tdata,
    input  logic   [ 7:0] m_axis_tkeep,
    input  logic          m_axis_tlast,
    input  logic          m_axis_tuser
);

  localparam int SEED = 1234;
  localparam logic [7:0] KEEP_ALL = 8'hFF;

  packet_t        packets             [$];
  packet_t        current;
  int             errors = 0;
  bit             partial_seen = 1'b0;
  int             random_state = SEED;

  // Previous beat, for the stability check under backpressure
  logic           held_valid = 1'b0;
  logic    [63:0] held_data;
  logic    [ 7:0] held_keep;
  logic           held_last;
  logic           held_user;

  function automatic void fail(string message);
    $display("switch ERROR at clock %0d: %s", clock, message);
    errors++;
  endfunction

  function automatic bit keep_contiguous(logic [7:0] keep);
    return keep != 8'h00 && ((keep + 8'h01) & keep) == 8'h00;
  endfunction

  initial m_axis_tready = 1'b0;

  always @(posedge clk) begin
    int draw;

    // Ready pattern
    draw         = $urandom(random_state) % 100;
    random_state = random_state + 1;
    m_axis_tready <= draw < ready_percent;

    if (rst_n && m_axis_tvalid) begin
      // A beat offered must hold until it is taken
      if (held_valid && (m_axis_tdata != held_data || m_axis_tkeep != held_keep ||
                         m_axis_tlast != held_last || m_axis_tuser != held_user))
        fail("beat changed while stalled");

      if (m_axis_tready) begin
        held_valid <= 1'b0;
        if (m_axis_tuser) begin
          if (!m_axis_tlast) fail("status beat without tlast");
          if (m_axis_tkeep != KEEP_ALL) fail("status beat with partial tkeep");
          current.status_word = m_axis_tdata;
          current.clock       = clock;
          packets.push_back(current);
          current.payload.delete();
          partial_seen = 1'b0;
        end else begin
          if (m_axis_tlast) fail("tlast on a payload beat");
          if (!keep_contiguous(m_axis_tkeep)) fail($sformatf("tkeep %h", m_axis_tkeep));
          if (partial_seen) fail("payload beat after a partial beat");
          if (m_axis_tkeep != KEEP_ALL) partial_seen = 1'b1;
          for (int b = 0; b < 8; b++) begin
            if (m_axis_tkeep[b]) current.payload.push_back(m_axis_tdata[8*b+:8]);
          end
        end
      end else begin
        held_valid <= 1'b1;
        held_data  <= m_axis_tdata;
        held_keep  <= m_axis_tkeep;
        held_last  <= m_axis_tlast;
        held_user  <= m_axis_tuser;
      end
    end else begin
      if (rst_n && held_valid) fail("tvalid dropped before the handshake");
      held_valid <= 1'b0;
    end

    // A reset drops whatever packet was open
    if (!rst_n) begin
      current.payload.delete();
      partial_seen = 1'b0;
    end
  end

endmodule
