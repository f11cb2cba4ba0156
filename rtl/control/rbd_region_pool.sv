// ============================================================================
// rbd_region_pool.sv : symbol and LLR region ownership
// ============================================================================

module rbd_region_pool
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG              = RBD_CFG_DEFAULT,
    parameter int       NUM_REGION_PORTS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Context state
    input logic [CFG.NUM_CONTEXTS-1:0] live,
    input logic [CFG.NUM_CONTEXTS-1:0] busy,
    input logic [CFG.NUM_CONTEXTS-1:0] dropping,
    input logic [           GEN_W-1:0] ctx_gen [CFG.NUM_CONTEXTS],

    // Unit ports
    input  logic              [NUM_REGION_PORTS-1:0] region_req_valid,
    output logic              [NUM_REGION_PORTS-1:0] region_req_ready,
    input  rbd_region_req_t                          region_req          [NUM_REGION_PORTS],
    output logic                                     region_grant_valid,
    output rbd_region_t                              region_grant,
    input  logic              [NUM_REGION_PORTS-1:0] region_release_valid,
    output logic              [NUM_REGION_PORTS-1:0] region_release_ready,
    input  rbd_region_t                              region_release      [NUM_REGION_PORTS],
    output logic                                     region_event_valid,
    output rbd_region_event_t                        region_event,

    // A dropping context has released every region
    output logic             drop_done,
    output logic [CTX_W-1:0] drop_ctx
);

  // ==========================================================================
  // Sizes and state
  // ==========================================================================

  localparam int CONTEXTS = int'(CFG.NUM_CONTEXTS);
  localparam int SYM_REGIONS = int'(CFG.SYMBUF_REGIONS);
  localparam int LLR_REGIONS = int'(CFG.LLR_REGIONS);
  localparam int REGION_PORT_W = NUM_REGION_PORTS > 1 ? $clog2(NUM_REGION_PORTS) : 1;

  typedef logic [CTX_W-1:0] ctx_index_t;
  typedef logic [LREGION_W-1:0] region_index_t;

  logic          [   CONTEXTS-1:0] sym_held;
  logic          [   CONTEXTS-1:0] llr_held;
  region_index_t                   sym_region[CONTEXTS];
  region_index_t                   llr_region[CONTEXTS];
  logic          [SYM_REGIONS-1:0] sym_free;
  logic          [LLR_REGIONS-1:0] llr_free;

  // ==========================================================================
  // Drop engine
  // ==========================================================================

  // Regions of a committed context go back one per clock. The first dropping
  // context after the last one finished is served, so that a context is freed
  // within three clocks per dropping context ahead of it.
  logic                            drop_any;
  logic                            drop_sym;
  logic                            drop_llr;
  ctx_index_t                      drop_last;

  always_comb begin
    drop_any = 1'b0;
    drop_ctx = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (dropping[c] && ctx_index_t'(c) <= drop_last) begin
        drop_any = 1'b1;
        drop_ctx = ctx_index_t'(c);
      end
    end
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (dropping[c] && ctx_index_t'(c) > drop_last) begin
        drop_any = 1'b1;
        drop_ctx = ctx_index_t'(c);
      end
    end
    drop_sym  = drop_any && sym_held[drop_ctx];
    drop_llr  = drop_any && !sym_held[drop_ctx] && llr_held[drop_ctx];
    drop_done = drop_any && !sym_held[drop_ctx] && !llr_held[drop_ctx];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drop_last <= ctx_index_t'(CONTEXTS - 1);
    else if (drop_done) drop_last <= drop_ctx;
  end

  // ==========================================================================
  // Releases from the units
  // ==========================================================================

  logic        [NUM_REGION_PORTS-1:0] release_match;
  logic                               release_win;
  logic        [   REGION_PORT_W-1:0] release_index;
  rbd_region_t                        release_now;

  // A release that does not match the owner is taken and dropped
  always_comb begin
    for (int p = 0; p < NUM_REGION_PORTS; p++) begin
      release_match[p] = enable && region_release_valid[p]
          && busy[region_release[p].tag.ctx]
          && ctx_gen[region_release[p].tag.ctx] == region_release[p].tag.gen
          && (region_release[p].pool == POOL_SYMBOL
              ? sym_held[region_release[p].tag.ctx]
                && sym_region[region_release[p].tag.ctx] == region_release[p].region
              : llr_held[region_release[p].tag.ctx]
                && llr_region[region_release[p].tag.ctx] == region_release[p].region);
    end
    release_win   = 1'b0;
    release_index = '0;
    for (int p = NUM_REGION_PORTS - 1; p >= 0; p--) begin
      if (release_match[p]) begin
        release_win   = !drop_sym && !drop_llr;
        release_index = REGION_PORT_W'(unsigned'(p));
      end
    end
    release_now = region_release[release_index];
    for (int p = 0; p < NUM_REGION_PORTS; p++) begin
      region_release_ready[p] = enable
          && (!release_match[p] || (release_win && release_index == REGION_PORT_W'(unsigned'(p))));
    end
  end

  // ==========================================================================
  // Grants
  // ==========================================================================

  // Lowest free region of each pool
  logic          sym_free_any;
  logic          llr_free_any;
  region_index_t sym_free_index;
  region_index_t llr_free_index;

  always_comb begin
    sym_free_any   = 1'b0;
    sym_free_index = '0;
    for (int r = SYM_REGIONS - 1; r >= 0; r--) begin
      if (sym_free[r]) begin
        sym_free_any   = 1'b1;
        sym_free_index = region_index_t'(r);
      end
    end
    llr_free_any   = 1'b0;
    llr_free_index = '0;
    for (int r = LLR_REGIONS - 1; r >= 0; r--) begin
      if (llr_free[r]) begin
        llr_free_any   = 1'b1;
        llr_free_index = region_index_t'(r);
      end
    end
  end

  logic            [NUM_REGION_PORTS-1:0] request_live;
  logic            [NUM_REGION_PORTS-1:0] request_held;
  logic            [NUM_REGION_PORTS-1:0] request_grantable;
  logic                                   grant_win;
  logic            [   REGION_PORT_W-1:0] grant_index;
  rbd_region_req_t                        grant_req;
  logic                                   grant_new;
  region_index_t                          grant_region;

  // A context that asks again for a pool it holds gets its own region back,
  // and a request from a dead instance is taken and dropped
  always_comb begin
    for (int p = 0; p < NUM_REGION_PORTS; p++) begin
      request_live[p] = enable && region_req_valid[p] && live[region_req[p].tag.ctx]
          && ctx_gen[region_req[p].tag.ctx] == region_req[p].tag.gen;
      request_held[p] = region_req[p].pool == POOL_SYMBOL
          ? sym_held[region_req[p].tag.ctx] : llr_held[region_req[p].tag.ctx];
      request_grantable[p] = request_live[p]
          && (request_held[p] || (region_req[p].pool == POOL_SYMBOL ? sym_free_any : llr_free_any));
    end
    grant_win   = 1'b0;
    grant_index = '0;
    for (int p = NUM_REGION_PORTS - 1; p >= 0; p--) begin
      if (request_grantable[p]) begin
        grant_win   = !drop_sym && !drop_llr && !release_win;
        grant_index = REGION_PORT_W'(unsigned'(p));
      end
    end
    grant_req = region_req[grant_index];
    grant_new = grant_win && !request_held[grant_index];
    if (request_held[grant_index]) begin
      grant_region = grant_req.pool == POOL_SYMBOL ? sym_region[grant_req.tag.ctx]
                                                   : llr_region[grant_req.tag.ctx];
    end else begin
      grant_region = grant_req.pool == POOL_SYMBOL ? sym_free_index : llr_free_index;
    end
    for (int p = 0; p < NUM_REGION_PORTS; p++) begin
      region_req_ready[p] = (enable && region_req_valid[p] && !request_live[p])
          || (grant_win && grant_index == REGION_PORT_W'(unsigned'(p)));
    end
  end

  // ==========================================================================
  // Broadcasts
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_grant_valid <= 1'b0;
      region_event_valid <= 1'b0;
    end else begin
      region_grant_valid <= grant_win;
      region_event_valid <= drop_sym || drop_llr || release_win || grant_new;
    end
  end

  always_ff @(posedge clk) begin
    region_grant <= '{tag: grant_req.tag, pool: grant_req.pool, region: grant_region};
    if (drop_sym) begin
      region_event <= '{
          grant: 1'b0,
          region: '{
              tag: '{ctx: drop_ctx, gen: ctx_gen[drop_ctx]},
              pool: POOL_SYMBOL,
              region: sym_region[drop_ctx]
          }
      };
    end else if (drop_llr) begin
      region_event <= '{
          grant: 1'b0,
          region: '{
              tag: '{ctx: drop_ctx, gen: ctx_gen[drop_ctx]},
              pool: POOL_LLR,
              region: llr_region[drop_ctx]
          }
      };
    end else if (release_win) begin
      region_event <= '{grant: 1'b0, region: release_now};
    end else begin
      region_event <= '{
          grant: 1'b1,
          region: '{tag: grant_req.tag, pool: grant_req.pool, region: grant_region}
      };
    end
  end

  // ==========================================================================
  // Ownership
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_held <= '0;
      llr_held <= '0;
      sym_free <= '1;
      llr_free <= '1;
      for (int c = 0; c < CONTEXTS; c++) begin
        sym_region[c] <= '0;
        llr_region[c] <= '0;
      end
    end else begin
      // End of a context
      if (drop_sym) begin
        sym_held[drop_ctx]             <= 1'b0;
        sym_free[sym_region[drop_ctx]] <= 1'b1;
      end
      if (drop_llr) begin
        llr_held[drop_ctx]             <= 1'b0;
        llr_free[llr_region[drop_ctx]] <= 1'b1;
      end

      // Release by a unit
      if (release_win) begin
        if (release_now.pool == POOL_SYMBOL) begin
          sym_held[release_now.tag.ctx] <= 1'b0;
          sym_free[release_now.region]  <= 1'b1;
        end else begin
          llr_held[release_now.tag.ctx] <= 1'b0;
          llr_free[release_now.region]  <= 1'b1;
        end
      end

      // Grant
      if (grant_new) begin
        if (grant_req.pool == POOL_SYMBOL) begin
          sym_held[grant_req.tag.ctx]   <= 1'b1;
          sym_region[grant_req.tag.ctx] <= grant_region;
          sym_free[grant_region]        <= 1'b0;
        end else begin
          llr_held[grant_req.tag.ctx]   <= 1'b1;
          llr_region[grant_req.tag.ctx] <= grant_region;
          llr_free[grant_region]        <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // No region owned twice, no grant of an owned region
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      sym_held
  ) + $countones(
      sym_free
  ) == SYM_REGIONS);
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      llr_held
  ) + $countones(
      llr_free
  ) == LLR_REGIONS);
  assert property (@(posedge clk) disable iff (!rst_n)
      !(grant_new && grant_req.pool == POOL_SYMBOL && !sym_free[grant_region]));
  assert property (@(posedge clk) disable iff (!rst_n)
      !(grant_new && grant_req.pool == POOL_LLR && !llr_free[grant_region]));

  // Only allocated contexts hold regions, and only live ones get new ones
  assert property (@(posedge clk) disable iff (!rst_n) ((sym_held | llr_held) & ~busy) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_new && !live[grant_req.tag.ctx]));
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_win && release_win));
`endif

endmodule
