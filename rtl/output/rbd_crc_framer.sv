// ============================================================================
// rbd_crc_framer.sv : CRC16 check, outcome claim and output stream
// ============================================================================

module rbd_crc_framer
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG      = RBD_CFG_DEFAULT,
    parameter type      dec_t    = rbd_pkg::rbd_dec_beat_t,
    parameter type      claim_t  = rbd_pkg::rbd_claim_t,
    parameter type      kill_t   = rbd_pkg::rbd_kill_t,
    parameter type      status_t = rbd_pkg::rbd_status_beat_t
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                dec_valid,
    output logic                dec_ready,
    input  dec_t                dec,
    input  logic                kill_valid,
    input  kill_t               kill,
    output logic                claim_valid,
    input  logic                claim_ready,
    input  logic                claim_committed,
    output claim_t              claim,
    input  logic                stream_full,
    input  logic                status_valid,
    output logic                status_ready,
    input  status_t             status,
    output logic                m_axis_tvalid,
    input  logic                m_axis_tready,
    output logic    [OUT_W-1:0] m_axis_tdata,
    output logic    [      7:0] m_axis_tkeep,
    output logic                m_axis_tlast,
    output logic    [      0:0] m_axis_tuser
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================

  localparam int BYTE_LANES = OUT_W / 8;
  localparam int MAX_BEATS = (MAX_PAYLOAD_BITS + CRC_BITS + OUT_W - 1) / OUT_W;
  localparam int BUFFER_DEPTH = 2 ** $clog2(MAX_BEATS);
  localparam int BEAT_W = $clog2(BUFFER_DEPTH);
  localparam int BEAT_BITS_W = $clog2(OUT_W);
  localparam int BYTES_W = PAYLOAD_BYTES_W;
  localparam int LANE_W = $clog2(BYTE_LANES);

  localparam logic [CRC_BITS-1:0] CRC16_POLY = 16'h1021;
  localparam logic [BEAT_W-1:0] LAST_BUFFER_BEAT = BEAT_W'(BUFFER_DEPTH - 1);
  localparam logic [KBITS_W-1:0] CRC_LENGTH = KBITS_W'(CRC_BITS);

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Bit-serial division unrolled over one beat, first bit in the MSB
  function automatic logic [CRC_BITS-1:0] crc16_beat(input logic [CRC_BITS-1:0] state,
                                                     input logic [OUT_W-1:0] data);
    logic [CRC_BITS-1:0] crc;
    logic                feedback;
    crc = state;
    for (int i = OUT_W - 1; i >= 0; i--) begin
      feedback = crc[CRC_BITS-1] ^ data[i];
      crc      = {crc[CRC_BITS-2:0], 1'b0} ^ (feedback ? CRC16_POLY : '0);
    end
    return crc;
  endfunction

  // Decoder beats carry the first bit in bit 63 and the stream carries byte 0 in lane 0
  function automatic logic [OUT_W-1:0] swap_lanes(input logic [OUT_W-1:0] data);
    logic [OUT_W-1:0] swapped;
    for (int lane = 0; lane < BYTE_LANES; lane++) begin
      swapped[8*lane+:8] = data[OUT_W-8-8*lane+:8];
    end
    return swapped;
  endfunction

  // ==========================================================================
  // Receive side
  // ==========================================================================

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_RECEIVE,
    RX_CLAIM,
    RX_HOLD
  } rx_state_e;

  rx_state_e                      rx_state;
  rbd_tag_t                       held_tag;
  logic         [     BEAT_W-1:0] write_index;
  logic         [   CRC_BITS-1:0] crc_state;
  logic         [    BYTES_W-1:0] held_bytes;
  rbd_outcome_e                   claim_outcome;
  rbd_reason_e                    claim_reason;
  logic                           claim_lost;

  logic                           dec_fire;
  logic                           kill_held;
  logic                           kill_first;
  logic                           claim_fire;
  logic                           payload_released;
  logic         [BEAT_BITS_W-1:0] tail_bits;
  logic         [      OUT_W-1:0] beat_mask;
  logic         [   CRC_BITS-1:0] crc_next;
  logic                           crc_pass;
  logic         [    KBITS_W-1:0] payload_bits;

  // A full stream queue holds the decoder at the start of its next block
  assign dec_ready    = (rx_state == RX_RECEIVE) || (rx_state == RX_IDLE && !stream_full);

  assign dec_fire     = dec_valid && dec_ready;
  assign kill_held    = kill_valid && (kill.tag == held_tag);
  assign kill_first   = kill_valid && dec_fire && dec.first && (kill.tag == dec.tag);
  assign claim_fire   = claim_valid && claim_ready;

  // Bits past K' in the last beat are cleared before the update. Trailing
  // zeros cannot turn a nonzero remainder into zero, so no short step is needed.
  assign tail_bits    = dec.k_prime[BEAT_BITS_W-1:0];
  assign beat_mask    = (dec.last && tail_bits != '0) ? ~({OUT_W{1'b1}} >> tail_bits) : '1;

  assign crc_next     = crc16_beat(dec.first ? '0 : crc_state, dec.data & beat_mask);
  assign crc_pass     = crc_next == '0;
  assign payload_bits = dec.k_prime - CRC_LENGTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_state      <= RX_IDLE;
      held_tag      <= '0;
      write_index   <= '0;
      crc_state     <= '0;
      held_bytes    <= '0;
      claim_outcome <= OUT_DECODED;
      claim_reason  <= RSN_NONE;
      claim_lost    <= 1'b0;
    end else begin
      case (rx_state)
        RX_IDLE, RX_RECEIVE: begin
          // held_tag is not yet loaded when the first beat arrives, so a kill
          // in that clock is matched against the beat itself
          if (kill_first) begin
            rx_state <= RX_IDLE;
          end else if (dec_fire && (dec.first || rx_state == RX_RECEIVE)) begin
            crc_state   <= crc_next;
            write_index <= dec.first ? BEAT_W'(1) : write_index + 1'b1;
            if (dec.first) held_tag <= dec.tag;

            // Outcome
            if (dec.last) begin
              rx_state   <= RX_CLAIM;
              claim_lost <= 1'b0;
              held_bytes <= BYTES_W'(payload_bits >> 3);
              if (!dec.converged) begin
                claim_outcome <= OUT_NOT_CONVERGED;
                claim_reason  <= dec.reason;
              end else begin
                claim_outcome <= crc_pass ? OUT_DECODED : OUT_CRC_FAIL;
                claim_reason  <= RSN_NONE;
              end
            end else begin
              rx_state <= RX_RECEIVE;
            end
          end

          // A kill drops the partial block. Any later beats of it are discarded in idle.
          if (rx_state == RX_RECEIVE && kill_held && !(dec_fire && dec.first)) begin
            rx_state <= RX_IDLE;
          end
        end

        RX_CLAIM: begin
          if (kill_held) claim_lost <= 1'b1;
          if (claim_fire) begin
            if (claim_outcome == OUT_DECODED && claim_committed && !claim_lost && !kill_held) begin
              rx_state <= RX_HOLD;
            end else begin
              rx_state <= RX_IDLE;
            end
          end
        end

        RX_HOLD: begin
          if (payload_released) rx_state <= RX_IDLE;
        end

        default: rx_state <= RX_IDLE;
      endcase
    end
  end

  assign claim_valid   = rx_state == RX_CLAIM;
  assign claim.tag     = held_tag;
  assign claim.outcome = claim_outcome;
  assign claim.reason  = claim_reason;

  // ==========================================================================
  // Payload buffer
  // ==========================================================================

  logic [BEAT_W-1:0] send_index;
  logic [BEAT_W-1:0] send_index_next;
  logic [ OUT_W-1:0] buffer_data;
  logic              buffer_write;
  logic [BEAT_W-1:0] buffer_write_index;

  assign buffer_write       = dec_fire && (dec.first || rx_state == RX_RECEIVE);
  assign buffer_write_index = dec.first ? '0 : write_index;

  // The read address runs one clock ahead, so buffer_data is always the
  // beat at send_index
  rbd_ram_2p #(
      .WIDTH(OUT_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (buffer_write),
      .wr_addr(buffer_write_index),
      .wr_data(dec.data),
      .rd_en  (1'b1),
      .rd_addr(send_index_next),
      .rd_data(buffer_data)
  );

  // ==========================================================================
  // Transmit side
  // ==========================================================================

  typedef enum logic [1:0] {
    TX_IDLE,
    TX_PAYLOAD,
    TX_STATUS
  } tx_state_e;

  tx_state_e                  tx_state;
  logic      [     OUT_W-1:0] status_word;
  logic                       out_free;
  logic                       status_slot;
  logic                       status_fire;
  logic      [    BEAT_W-1:0] last_send_index;
  logic      [    LANE_W-1:0] tail_lanes;
  logic      [BYTE_LANES-1:0] last_keep;
  logic      [BYTE_LANES-1:0] beat_keep;
  logic      [     OUT_W-1:0] beat_data;
  logic                       payload_beat;
  logic                       status_decoded;

  assign status_decoded   = status.word[SW_OUTCOME_LSB+:3] == OUT_DECODED;

  assign out_free         = !m_axis_tvalid || m_axis_tready;

  // A status word is taken while the one before it leaves, so that words
  // without payload go out one a clock
  assign status_slot      = (tx_state == TX_IDLE) || (tx_state == TX_STATUS && out_free);
  assign status_ready     = status_slot && (!status_decoded || rx_state == RX_HOLD);
  assign status_fire      = status_valid && status_ready;
  assign last_send_index  = BEAT_W'((held_bytes - 1'b1) >> LANE_W);
  assign tail_lanes       = held_bytes[LANE_W-1:0];
  assign last_keep        = (tail_lanes == '0) ? '1 : ~({BYTE_LANES{1'b1}} << tail_lanes);
  assign payload_beat     = (tx_state == TX_PAYLOAD) && out_free;
  assign payload_released = payload_beat && (send_index == last_send_index);

  always_comb begin
    beat_keep = (send_index == last_send_index) ? last_keep : '1;
    beat_data = swap_lanes(buffer_data);
    for (int lane = 0; lane < BYTE_LANES; lane++) begin
      if (!beat_keep[lane]) beat_data[8*lane+:8] = '0;
    end
  end

  always_comb begin
    send_index_next = send_index;
    if (tx_state != TX_PAYLOAD) send_index_next = '0;
    else if (payload_beat && !payload_released) send_index_next = send_index + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_state   <= TX_IDLE;
      send_index <= '0;
    end else begin
      send_index <= send_index_next;
      case (tx_state)
        TX_IDLE: begin
          if (status_fire) tx_state <= status_decoded ? TX_PAYLOAD : TX_STATUS;
        end
        TX_PAYLOAD: begin
          if (payload_released) tx_state <= TX_STATUS;
        end
        TX_STATUS: begin
          if (status_fire) tx_state <= status_decoded ? TX_PAYLOAD : TX_STATUS;
          else if (out_free) tx_state <= TX_IDLE;
        end
        default: tx_state <= TX_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (status_fire) status_word <= status.word;
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
    end else if (out_free) begin
      m_axis_tvalid <= payload_beat || (tx_state == TX_STATUS);
    end
  end

  always_ff @(posedge clk) begin
    if (payload_beat) begin
      m_axis_tdata <= beat_data;
      m_axis_tkeep <= beat_keep;
      m_axis_tlast <= 1'b0;
      m_axis_tuser <= 1'b0;
    end else if (tx_state == TX_STATUS && out_free) begin
      m_axis_tdata <= status_word;
      m_axis_tkeep <= '1;
      m_axis_tlast <= 1'b1;
      m_axis_tuser <= 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [OUT_W+BYTE_LANES+1:0] out_beat;
  logic                        out_stall;
  logic                        claim_stall;

  assign out_beat    = {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser};
  assign out_stall   = m_axis_tvalid && !m_axis_tready;
  assign claim_stall = claim_valid && !claim_ready;

  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> m_axis_tvalid);
  assert property (@(posedge clk) disable iff (!rst_n) out_stall |=> $stable(out_beat));
  assert property (@(posedge clk) disable iff (!rst_n) claim_stall |=> claim_valid);
  assert property (@(posedge clk) disable iff (!rst_n) claim_stall |=> $stable(claim));
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(dec_fire && rx_state == RX_RECEIVE && !dec.first &&
                     write_index == LAST_BUFFER_BEAT));
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(status_fire && status_decoded && status.tag != held_tag));
  assert property (@(posedge clk) disable iff (!rst_n) !(rx_state == RX_HOLD && kill_held));
  assert property (@(posedge clk) disable iff (!rst_n)
                   tx_state == TX_PAYLOAD |-> rx_state == RX_HOLD);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_tvalid));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(dec_ready));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(claim_valid));
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(status_ready));
`endif

endmodule
