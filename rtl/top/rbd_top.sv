// ============================================================================
// rbd_top.sv : burst demodulator and decoder top level
// ============================================================================

module rbd_top
  import rbd_pkg::*;
#(
    parameter rbd_cfg_t CFG = RBD_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Samples
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [     IQ_W-1:0] s_axis_tdata,
    input  logic [CARRIER_W-1:0] s_axis_tuser,

    // Time base
    input logic              sf_pulse,
    input logic [SLOT_W-1:0] slot_count,

    // APB4
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    // Payloads and status words
    output logic             m_axis_tvalid,
    input  logic             m_axis_tready,
    output logic [OUT_W-1:0] m_axis_tdata,
    output logic [      7:0] m_axis_tkeep,
    output logic             m_axis_tlast,
    output logic             m_axis_tuser,

    output logic irq
);

  // ==========================================================================
  // Port assignments
  // ==========================================================================

  localparam int NUM_CARRIERS = int'(CFG.NUM_CARRIERS);
  localparam int GROUPS = int'(CFG.LANE_GROUPS);

  // Claim ports, the CRC and framer first because its commits are never killed
  localparam int CLAIM_FRAMER = 0;
  localparam int CLAIM_DETECTOR = 1;
  localparam int CLAIM_ESTIMATOR = 2;
  localparam int CLAIM_TIMING = 3;
  localparam int CLAIM_SYMBUF = 4;
  localparam int CLAIM_DEMATCHER = 5;
  localparam int CLAIM_JOB_QUEUE = 6;
  localparam int CLAIM_DECODER = 7;
  localparam int CLAIM_DEMAPPER = 8;
  localparam int CLAIM_TRACKER = 9;
  localparam int CLAIM_PORTS = 10;

  localparam int REGION_SYMBOL = 0;
  localparam int REGION_LLR = 1;
  localparam int REGION_PORTS = 2;

  localparam int METRIC_ESTIMATOR = 0;
  localparam int METRIC_TRACKER = 1;
  localparam int METRIC_DEMAPPER = 2;
  localparam int METRIC_DECODER = 3;
  localparam int METRIC_PORTS = 4;

  localparam int MEMPORT_PLAN = 0;
  localparam int MEMPORT_RING = 1;
  localparam int MEMPORT_SYMBUF = 2;
  localparam int MEMPORT_LLR = 3;
  localparam int MEMPORT_DECODER = 4;
  localparam int MEMPORT_DETECT = 5;
  localparam int MEMPORT_DEMAPPER = 6;
  localparam int MEMPORT_TIMING = 7;
  localparam int MEMPORT_TRACKER = 8;
  localparam int MEM_PORTS = 9;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic reset_sync_n;
  logic reset_n;

  rbd_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(reset_sync_n)
  );

  // The raw reset also holds the tree directly. The synchronizer clears on
  // an edge only, so a simulation that starts with rst_n already low would
  // otherwise see its power-up value until the first clock.
  assign reset_n = reset_sync_n && rst_n;

  // ==========================================================================
  // Shared signals
  // ==========================================================================

  rbd_ctrl_t ctrl;

  logic      sweep_done;
  logic      ring_sweep_done;
  logic      plan_sweep_done;
  logic      symbuf_sweep_done;
  logic      llr_sweep_done;
  logic      decoder_sweep_done;
  logic      detector_sweep_done;

  assign sweep_done = ring_sweep_done && plan_sweep_done && symbuf_sweep_done &&
      llr_sweep_done && decoder_sweep_done && detector_sweep_done;

  // Carrier state
  logic [    SCOUNT_W-1:0]               sample_count        [NUM_CARRIERS];
  logic [    SCOUNT_W-1:0]               input_count         [NUM_CARRIERS];
  logic [    SCOUNT_W-1:0]               slot_base           [NUM_CARRIERS];
  logic [      SLOT_W-1:0]               slot_base_slot      [NUM_CARRIERS];
  logic [NUM_CARRIERS-1:0]               slot_base_valid;
  logic [NUM_CARRIERS-1:0]               stall;
  logic [    METRIC_W-1:0]               noise_floor         [NUM_CARRIERS];
  logic [NUM_CARRIERS-1:0]               window_open;
  logic [            31:0]               dropped_count;
  logic                                  input_error;
  logic [NUM_CARRIERS-1:0][SCOUNT_W-1:0] sample_count_packed;
  logic [NUM_CARRIERS-1:0][METRIC_W-1:0] noise_ref_packed;
  logic [NUM_CARRIERS-1:0]               noise_ref_valid;

  for (genvar carrier = 0; carrier < NUM_CARRIERS; carrier++) begin : g_carrier
    assign sample_count_packed[carrier] = sample_count[carrier];
  end

  // The ingress holds its floor from the window requests, and the detector
  // scales its threshold from that floor alone, so the open windows and the
  // report's noise reference have no reader
  logic unused_noise_inputs;

  assign unused_noise_inputs = ^{window_open, noise_ref_packed, noise_ref_valid};

  // Ring
  logic ring_wr_valid;
  rbd_ring_wr_t ring_wr;
  logic det_ring_req_valid;
  logic det_ring_req_ready;
  rbd_ring_req_t det_ring_req;
  logic det_ring_rsp_valid;
  rbd_ring_rsp_t det_ring_rsp;
  logic tim_ring_req_valid;
  logic tim_ring_req_ready;
  rbd_ring_req_t tim_ring_req;
  logic tim_ring_rsp_valid;
  rbd_ring_rsp_t tim_ring_rsp;

  // Plan
  logic plan_req_valid;
  logic plan_req_ready;
  rbd_plan_req_t plan_req;
  logic plan_rsp_valid;
  rbd_plan_rsp_t plan_rsp;
  logic plan_swap_request;
  logic [COUNT_W-1:0] plan_shadow_count;
  logic plan_count_wr_valid;
  logic plan_count_refused;
  logic plan_active_bank;
  logic [COUNT_W-1:0] plan_active_count;
  logic [COUNT_W-1:0] plan_table_shadow_count;
  logic plan_swap_pending;
  logic plan_flushing;
  logic plan_swap_done;
  logic walk_req_valid;
  logic walk_req_ready;
  logic [ENTRY_W-1:0] walk_req;
  logic walk_rsp_valid;
  rbd_plan_walk_t walk_rsp;
  logic flush_done;
  logic [SLOT_INDEX_W-1:0] slot_index;

  // Scheduling and contexts
  logic sched_req_valid;
  logic sched_req_ready;
  rbd_sched_req_t sched_req;
  logic ctx_start_valid;
  rbd_ctx_start_t ctx_start;
  logic win_req_valid;
  logic win_req_ready;
  rbd_win_req_t win_req;
  logic win_req_taken;
  logic detected_valid;
  rbd_detected_t detected;
  logic armed_valid;
  rbd_tag_t armed;
  logic kill_valid;
  rbd_kill_t kill;
  logic commit_valid;
  logic commit_ready;
  rbd_commit_t commit;

  // Claims
  logic [CLAIM_PORTS-1:0] claim_valid;
  logic [CLAIM_PORTS-1:0] claim_ready;
  rbd_claim_t claim[CLAIM_PORTS];

  // Only the framer holds data past its claim, so the other results are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CLAIM_PORTS-1:0] claim_committed;
  /* verilator lint_on UNUSEDSIGNAL */

  // Regions
  logic [REGION_PORTS-1:0] region_req_valid;
  logic [REGION_PORTS-1:0] region_req_ready;
  rbd_region_req_t region_req[REGION_PORTS];
  logic [REGION_PORTS-1:0] region_release_valid;
  logic [REGION_PORTS-1:0] region_release_ready;
  rbd_region_t region_release[REGION_PORTS];
  logic region_grant_valid;
  rbd_region_t region_grant;
  logic region_event_valid;
  rbd_region_event_t region_event;

  // Metrics and memory events
  logic [METRIC_PORTS-1:0] metric_valid;
  logic [METRIC_PORTS-1:0] metric_ready;
  rbd_metric_t metric[METRIC_PORTS];
  logic [MEM_PORTS-1:0] mem_event_valid;
  logic [MEM_PORTS-1:0] mem_event_ready;
  rbd_mem_event_t mem_event[MEM_PORTS];
  logic [MEM_LOST_W-1:0] mem_event_lost[MEM_PORTS];
  logic detect_lost;
  logic demapper_lost;
  logic [1:0] symbuf_lost;
  logic [1:0] timing_lost;
  logic [1:0] tracker_lost;
  logic [rbd_decode_pkg::LLR_LOST_W-1:0] llr_lost;

  // Detection
  rbd_detect_pkg::rbd_det_hit_t hit;
  logic hit_valid;
  logic hit_ready;
  logic store_rd_en;
  logic [rbd_detect_pkg::STORE_ADDR_W-1:0] store_rd_addr;
  logic [RING_WORD_W-1:0] store_rd_data;
  logic store_rd_error;
  logic store_release_valid;
  logic store_release_bank;
  logic est_valid;
  logic est_ready;
  rbd_est_t est;

  // Symbols
  logic symbuf_wr_valid;
  logic symbuf_wr_ready;
  rbd_symbuf_wr_t symbuf_wr;
  logic symbuf_rd_valid;
  logic symbuf_rd_ready;
  rbd_symbuf_rd_t symbuf_rd;
  logic symbuf_rsp_valid;
  rbd_symbuf_rsp_t symbuf_rsp;
  logic sym_written_valid;
  rbd_sym_count_t sym_written;
  logic sym_freed_valid;
  rbd_sym_count_t sym_freed;
  logic sym_valid;
  logic sym_ready;
  rbd_sym_t sym;
  logic llr_valid;
  logic llr_ready;
  rbd_llr_beat_t llr;

  // Decoding
  logic chunk_req_valid;
  logic chunk_req_ready;
  rbd_decode_pkg::rbd_chunk_req_t chunk_req;
  logic chunk_rsp_valid;
  rbd_decode_pkg::rbd_chunk_rsp_t chunk_rsp;
  logic job_valid;
  logic job_ready;
  rbd_job_t job;
  logic dispatch_valid;
  logic dispatch_ready;
  rbd_dispatch_t dispatch;
  logic [GROUPS-1:0] group_free;
  logic job_done_valid;
  rbd_job_done_t job_done;
  logic load_req_valid;
  logic load_req_ready;
  rbd_llr_load_req_t load_req;
  logic load_rsp_valid;
  rbd_llr_load_rsp_t load_rsp;
  logic dec_valid;
  logic dec_ready;
  rbd_dec_beat_t dec;

  // Output and reports
  logic status_valid;
  logic status_ready;
  rbd_status_beat_t status;
  logic stream_full;
  logic report_rd_valid;
  logic report_rd_status;
  logic [CARRIER_W+$bits(rbd_outcome_e)-1:0] report_rd_index;
  logic report_rd_rsp_valid;
  logic [31:0] report_rd_rsp_data;
  logic [$clog2(CFG.STATUS_DEPTH+1)-1:0] status_level;
  logic status_overflow;
  logic [31:0] status_lost_count;
  logic [31:0] stream_lost_count;

  // ==========================================================================
  // Registers and plan
  // ==========================================================================

  rbd_apb_regs #(
      .CFG      (CFG),
      .MEM_PORTS(MEM_PORTS)
  ) u_apb_regs (
      .clk                (clk),
      .rst_n              (reset_n),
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
      .count_wr_valid     (plan_count_wr_valid),
      .count_wr           (plan_shadow_count),
      .count_wr_refused   (plan_count_refused),
      .swap_req           (plan_swap_request),
      .swap_pending       (plan_swap_pending),
      .flushing           (plan_flushing),
      .active_bank        (plan_active_bank),
      .active_count       (plan_active_count),
      .shadow_count       (plan_table_shadow_count),
      .swap_done          (plan_swap_done),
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

  rbd_plan_table #(
      .CFG(CFG)
  ) u_plan_table (
      .clk             (clk),
      .rst_n           (reset_n),
      .ctrl            (ctrl),
      .sf_pulse        (sf_pulse),
      .plan_req_valid  (plan_req_valid),
      .plan_req_ready  (plan_req_ready),
      .plan_req        (plan_req),
      .plan_rsp_valid  (plan_rsp_valid),
      .plan_rsp        (plan_rsp),
      .count_wr_valid  (plan_count_wr_valid),
      .count_wr        (plan_shadow_count),
      .count_wr_refused(plan_count_refused),
      .swap_req        (plan_swap_request),
      .walk_req_valid  (walk_req_valid),
      .walk_req_ready  (walk_req_ready),
      .walk_req        (walk_req),
      .walk_rsp_valid  (walk_rsp_valid),
      .walk_rsp        (walk_rsp),
      .flush_done      (flush_done),
      .active_bank     (plan_active_bank),
      .active_count    (plan_active_count),
      .shadow_count    (plan_table_shadow_count),
      .swap_pending    (plan_swap_pending),
      .flushing        (plan_flushing),
      .swap_done       (plan_swap_done),
      .mem_event_valid (mem_event_valid[MEMPORT_PLAN]),
      .mem_event_ready (mem_event_ready[MEMPORT_PLAN]),
      .mem_event       (mem_event[MEMPORT_PLAN]),
      .mem_event_lost  (mem_event_lost[MEMPORT_PLAN]),
      .sweep_done      (plan_sweep_done)
  );

  // ==========================================================================
  // Ingress, ring, scheduler and contexts
  // ==========================================================================

  assign win_req_taken = win_req_valid && win_req_ready;

  rbd_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk            (clk),
      .rst_n          (reset_n),
      .ctrl           (ctrl),
      .sweep_done     (sweep_done),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .slot_count     (slot_count),
      .window_valid   (win_req_taken),
      .window         (win_req),
      .ring_wr_valid  (ring_wr_valid),
      .ring_wr        (ring_wr),
      .sample_count   (sample_count),
      .input_count    (input_count),
      .slot_base      (slot_base),
      .slot_base_slot (slot_base_slot),
      .slot_base_valid(slot_base_valid),
      .stall          (stall),
      .noise_floor    (noise_floor),
      .dropped_count  (dropped_count),
      .input_error    (input_error)
  );

  rbd_sample_ring #(
      .CFG(CFG)
  ) u_sample_ring (
      .clk               (clk),
      .rst_n             (reset_n),
      .ring_wr_valid     (ring_wr_valid),
      .ring_wr           (ring_wr),
      .det_ring_req_valid(det_ring_req_valid),
      .det_ring_req_ready(det_ring_req_ready),
      .det_ring_req      (det_ring_req),
      .det_ring_rsp_valid(det_ring_rsp_valid),
      .det_ring_rsp      (det_ring_rsp),
      .tim_ring_req_valid(tim_ring_req_valid),
      .tim_ring_req_ready(tim_ring_req_ready),
      .tim_ring_req      (tim_ring_req),
      .tim_ring_rsp_valid(tim_ring_rsp_valid),
      .tim_ring_rsp      (tim_ring_rsp),
      .mem_event_valid   (mem_event_valid[MEMPORT_RING]),
      .mem_event_ready   (mem_event_ready[MEMPORT_RING]),
      .mem_event         (mem_event[MEMPORT_RING]),
      .sweep_done        (ring_sweep_done)
  );

  // Lost memory events. The ring holds its reads until its event queue has
  // room, so it never loses one.
  assign mem_event_lost[MEMPORT_RING] = '0;
  assign mem_event_lost[MEMPORT_SYMBUF] = MEM_LOST_W'(symbuf_lost);
  assign mem_event_lost[MEMPORT_LLR] = MEM_LOST_W'(llr_lost);
  assign mem_event_lost[MEMPORT_DETECT] = MEM_LOST_W'(detect_lost);
  assign mem_event_lost[MEMPORT_DEMAPPER] = MEM_LOST_W'(demapper_lost);
  assign mem_event_lost[MEMPORT_TRACKER] = MEM_LOST_W'(tracker_lost);

  rbd_scheduler #(
      .CFG(CFG)
  ) u_scheduler (
      .clk            (clk),
      .rst_n          (reset_n),
      .ctrl           (ctrl),
      .slot_count     (slot_count),
      .sf_pulse       (sf_pulse),
      .slot_index     (slot_index),
      .sample_count   (sample_count),
      .slot_base      (slot_base),
      .slot_base_slot (slot_base_slot),
      .slot_base_valid(slot_base_valid),
      .stall          (stall),
      .walk_req_valid (walk_req_valid),
      .walk_req_ready (walk_req_ready),
      .walk_req       (walk_req),
      .walk_rsp_valid (walk_rsp_valid),
      .walk_rsp       (walk_rsp),
      .active_count   (plan_active_count),
      .flush_done     (flush_done),
      .sched_req_valid(sched_req_valid),
      .sched_req_ready(sched_req_ready),
      .sched_req      (sched_req)
  );

  // The context manager takes the input count, so that a burst end is
  // reached when its last sample arrives rather than when its ring word
  // fills or is flushed. This keeps the watchdog within its bound on slow
  // carriers and keeps a short stall timeout from ending a finished burst.
  rbd_context_mgr #(
      .CFG             (CFG),
      .NUM_CLAIM_PORTS (CLAIM_PORTS),
      .NUM_REGION_PORTS(REGION_PORTS)
  ) u_context_mgr (
      .clk                 (clk),
      .rst_n               (reset_n),
      .ctrl                (ctrl),
      .sample_count        (input_count),
      .stall               (stall),
      .window_open         (window_open),
      .sched_req_valid     (sched_req_valid),
      .sched_req_ready     (sched_req_ready),
      .sched_req           (sched_req),
      .ctx_start_valid     (ctx_start_valid),
      .ctx_start           (ctx_start),
      .win_req_valid       (win_req_valid),
      .win_req_ready       (win_req_ready),
      .win_req             (win_req),
      .detected_valid      (detected_valid),
      .detected            (detected),
      .armed_valid         (armed_valid),
      .armed               (armed),
      .claim_valid         (claim_valid),
      .claim_ready         (claim_ready),
      .claim_committed     (claim_committed),
      .claim               (claim),
      .region_req_valid    (region_req_valid),
      .region_req_ready    (region_req_ready),
      .region_req          (region_req),
      .region_grant_valid  (region_grant_valid),
      .region_grant        (region_grant),
      .region_release_valid(region_release_valid),
      .region_release_ready(region_release_ready),
      .region_release      (region_release),
      .region_event_valid  (region_event_valid),
      .region_event        (region_event),
      .commit_valid        (commit_valid),
      .commit_ready        (commit_ready),
      .commit              (commit),
      .kill_valid          (kill_valid),
      .kill                (kill)
  );

  // ==========================================================================
  // Detection and estimation
  // ==========================================================================

  rbd_preamble_detector #(
      .CFG(CFG)
  ) u_preamble_detector (
      .clk               (clk),
      .rst_n             (reset_n),
      .ctrl              (ctrl),
      .win_req_valid     (win_req_valid),
      .win_req_ready     (win_req_ready),
      .win_req           (win_req),
      .sample_count      (sample_count),
      .noise_floor       (noise_floor),
      .det_ring_req_valid(det_ring_req_valid),
      .det_ring_req_ready(det_ring_req_ready),
      .det_ring_req      (det_ring_req),
      .det_ring_rsp_valid(det_ring_rsp_valid),
      .det_ring_rsp      (det_ring_rsp),
      .detected_valid    (detected_valid),
      .detected          (detected),
      .kill_valid        (kill_valid),
      .kill              (kill),
      .claim_valid       (claim_valid[CLAIM_DETECTOR]),
      .claim_ready       (claim_ready[CLAIM_DETECTOR]),
      .claim             (claim[CLAIM_DETECTOR]),
      .hit_valid         (hit_valid),
      .hit_ready         (hit_ready),
      .hit               (hit),
      .store_rd_en       (store_rd_en),
      .store_rd_addr     (store_rd_addr),
      .store_rd_data     (store_rd_data),
      .store_rd_error    (store_rd_error),
      .release_valid     (store_release_valid),
      .release_bank      (store_release_bank),
      .mem_event_valid   (mem_event_valid[MEMPORT_DETECT]),
      .mem_event_ready   (mem_event_ready[MEMPORT_DETECT]),
      .mem_event         (mem_event[MEMPORT_DETECT]),
      .mem_event_lost    (detect_lost),
      .sweep_done        (detector_sweep_done)
  );

  rbd_preamble_est #(
      .CFG(CFG)
  ) u_preamble_est (
      .clk           (clk),
      .rst_n         (reset_n),
      .hit_valid     (hit_valid),
      .hit_ready     (hit_ready),
      .hit           (hit),
      .store_rd_en   (store_rd_en),
      .store_rd_addr (store_rd_addr),
      .store_rd_data (store_rd_data),
      .store_rd_error(store_rd_error),
      .release_valid (store_release_valid),
      .release_bank  (store_release_bank),
      .kill_valid    (kill_valid),
      .kill          (kill),
      .est_valid     (est_valid),
      .est_ready     (est_ready),
      .est           (est),
      .detected_valid(detected_valid),
      .detected      (detected),
      .metric_valid  (metric_valid[METRIC_ESTIMATOR]),
      .metric_ready  (metric_ready[METRIC_ESTIMATOR]),
      .metric        (metric[METRIC_ESTIMATOR]),
      .claim_valid   (claim_valid[CLAIM_ESTIMATOR]),
      .claim_ready   (claim_ready[CLAIM_ESTIMATOR]),
      .claim         (claim[CLAIM_ESTIMATOR])
  );

  // ==========================================================================
  // Timing, symbols, phase and demapping
  // ==========================================================================

  rbd_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk               (clk),
      .rst_n             (reset_n),
      .ctrl              (ctrl),
      .kill_valid        (kill_valid),
      .kill              (kill),
      .est_valid         (est_valid),
      .est_ready         (est_ready),
      .est               (est),
      .sample_count      (sample_count_packed),
      .tim_ring_req_valid(tim_ring_req_valid),
      .tim_ring_req_ready(tim_ring_req_ready),
      .tim_ring_req      (tim_ring_req),
      .tim_ring_rsp_valid(tim_ring_rsp_valid),
      .tim_ring_rsp      (tim_ring_rsp),
      .region_req_valid  (region_req_valid[REGION_SYMBOL]),
      .region_req_ready  (region_req_ready[REGION_SYMBOL]),
      .region_req        (region_req[REGION_SYMBOL]),
      .region_grant_valid(region_grant_valid),
      .region_grant      (region_grant),
      .sym_freed_valid   (sym_freed_valid),
      .sym_freed         (sym_freed),
      .symbuf_wr_valid   (symbuf_wr_valid),
      .symbuf_wr_ready   (symbuf_wr_ready),
      .symbuf_wr         (symbuf_wr),
      .sym_written_valid (sym_written_valid),
      .sym_written       (sym_written),
      .claim_valid       (claim_valid[CLAIM_TIMING]),
      .claim_ready       (claim_ready[CLAIM_TIMING]),
      .claim             (claim[CLAIM_TIMING]),
      .mem_event_valid   (mem_event_valid[MEMPORT_TIMING]),
      .mem_event_ready   (mem_event_ready[MEMPORT_TIMING]),
      .mem_event         (mem_event[MEMPORT_TIMING]),
      .mem_event_lost    (timing_lost)
  );

  assign mem_event_lost[MEMPORT_TIMING] = MEM_LOST_W'(timing_lost);

  rbd_symbuf #(
      .CFG(CFG)
  ) u_symbuf (
      .clk               (clk),
      .rst_n             (reset_n),
      .ctrl              (ctrl),
      .symbuf_wr_valid   (symbuf_wr_valid),
      .symbuf_wr_ready   (symbuf_wr_ready),
      .symbuf_wr         (symbuf_wr),
      .symbuf_rd_valid   (symbuf_rd_valid),
      .symbuf_rd_ready   (symbuf_rd_ready),
      .symbuf_rd         (symbuf_rd),
      .symbuf_rsp_valid  (symbuf_rsp_valid),
      .symbuf_rsp        (symbuf_rsp),
      .region_event_valid(region_event_valid),
      .region_event      (region_event),
      .kill_valid        (kill_valid),
      .kill              (kill),
      .claim_valid       (claim_valid[CLAIM_SYMBUF]),
      .claim_ready       (claim_ready[CLAIM_SYMBUF]),
      .claim             (claim[CLAIM_SYMBUF]),
      .mem_event_valid   (mem_event_valid[MEMPORT_SYMBUF]),
      .mem_event_ready   (mem_event_ready[MEMPORT_SYMBUF]),
      .mem_event         (mem_event[MEMPORT_SYMBUF]),
      .mem_event_lost    (symbuf_lost),
      .sweep_done        (symbuf_sweep_done)
  );

  rbd_phase_tracker #(
      .CFG(CFG)
  ) u_phase_tracker (
      .clk                 (clk),
      .rst_n               (reset_n),
      .ctx_start_valid     (ctx_start_valid),
      .ctx_start           (ctx_start),
      .kill_valid          (kill_valid),
      .kill                (kill),
      .est_valid           (est_valid),
      .est_ready           (est_ready),
      .est                 (est),
      .region_grant_valid  (region_grant_valid),
      .region_grant        (region_grant),
      .symbuf_wr_valid     (symbuf_wr_valid),
      .symbuf_wr_ready     (symbuf_wr_ready),
      .symbuf_wr           (symbuf_wr),
      .sym_written_valid   (sym_written_valid),
      .sym_written         (sym_written),
      .sym_freed_valid     (sym_freed_valid),
      .sym_freed           (sym_freed),
      .symbuf_rd_valid     (symbuf_rd_valid),
      .symbuf_rd_ready     (symbuf_rd_ready),
      .symbuf_rd           (symbuf_rd),
      .symbuf_rsp_valid    (symbuf_rsp_valid),
      .symbuf_rsp          (symbuf_rsp),
      .sym_valid           (sym_valid),
      .sym_ready           (sym_ready),
      .sym                 (sym),
      .region_req_valid    (region_req_valid[REGION_LLR]),
      .region_req_ready    (region_req_ready[REGION_LLR]),
      .region_req          (region_req[REGION_LLR]),
      .region_release_valid(region_release_valid[REGION_SYMBOL]),
      .region_release_ready(region_release_ready[REGION_SYMBOL]),
      .region_release      (region_release[REGION_SYMBOL]),
      .metric_valid        (metric_valid[METRIC_TRACKER]),
      .metric_ready        (metric_ready[METRIC_TRACKER]),
      .metric              (metric[METRIC_TRACKER]),
      .claim_valid         (claim_valid[CLAIM_TRACKER]),
      .claim_ready         (claim_ready[CLAIM_TRACKER]),
      .claim               (claim[CLAIM_TRACKER]),
      .mem_event_valid     (mem_event_valid[MEMPORT_TRACKER]),
      .mem_event_ready     (mem_event_ready[MEMPORT_TRACKER]),
      .mem_event           (mem_event[MEMPORT_TRACKER]),
      .mem_event_lost      (tracker_lost)
  );

  rbd_demapper #(
      .CFG(CFG)
  ) u_demapper (
      .clk            (clk),
      .rst_n          (reset_n),
      .ctx_start_valid(ctx_start_valid),
      .ctx_start      (ctx_start),
      .kill_valid     (kill_valid),
      .kill           (kill),
      .sym_valid      (sym_valid),
      .sym_ready      (sym_ready),
      .sym            (sym),
      .llr_valid      (llr_valid),
      .llr_ready      (llr_ready),
      .llr            (llr),
      .metric_valid   (metric_valid[METRIC_DEMAPPER]),
      .metric_ready   (metric_ready[METRIC_DEMAPPER]),
      .metric         (metric[METRIC_DEMAPPER]),
      .claim_valid    (claim_valid[CLAIM_DEMAPPER]),
      .claim_ready    (claim_ready[CLAIM_DEMAPPER]),
      .claim          (claim[CLAIM_DEMAPPER]),
      .mem_event_valid(mem_event_valid[MEMPORT_DEMAPPER]),
      .mem_event_ready(mem_event_ready[MEMPORT_DEMAPPER]),
      .mem_event      (mem_event[MEMPORT_DEMAPPER]),
      .mem_event_lost (demapper_lost)
  );

  // ==========================================================================
  // Rate recovery and decoding
  // ==========================================================================

  rbd_dematcher #(
      .CFG(CFG)
  ) u_dematcher (
      .clk               (clk),
      .rst_n             (reset_n),
      .ctx_start_valid   (ctx_start_valid),
      .ctx_start         (ctx_start),
      .kill_valid        (kill_valid),
      .kill              (kill),
      .llr_valid         (llr_valid),
      .llr_ready         (llr_ready),
      .llr               (llr),
      .region_grant_valid(region_grant_valid),
      .region_grant      (region_grant),
      .chunk_req_valid   (chunk_req_valid),
      .chunk_req_ready   (chunk_req_ready),
      .chunk_req         (chunk_req),
      .chunk_rsp_valid   (chunk_rsp_valid),
      .chunk_rsp         (chunk_rsp),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job               (job),
      .claim_valid       (claim_valid[CLAIM_DEMATCHER]),
      .claim_ready       (claim_ready[CLAIM_DEMATCHER]),
      .claim             (claim[CLAIM_DEMATCHER])
  );

  rbd_llr_pool #(
      .CFG(CFG)
  ) u_llr_pool (
      .clk               (clk),
      .rst_n             (reset_n),
      .ctrl              (ctrl),
      .region_event_valid(region_event_valid),
      .region_event      (region_event),
      .chunk_req_valid   (chunk_req_valid),
      .chunk_req_ready   (chunk_req_ready),
      .chunk_req         (chunk_req),
      .chunk_rsp_valid   (chunk_rsp_valid),
      .chunk_rsp         (chunk_rsp),
      .load_req_valid    (load_req_valid),
      .load_req_ready    (load_req_ready),
      .load_req          (load_req),
      .load_rsp_valid    (load_rsp_valid),
      .load_rsp          (load_rsp),
      .mem_event_valid   (mem_event_valid[MEMPORT_LLR]),
      .mem_event_ready   (mem_event_ready[MEMPORT_LLR]),
      .mem_event         (mem_event[MEMPORT_LLR]),
      .mem_event_lost    (llr_lost),
      .sweep_done        (llr_sweep_done)
  );

  rbd_job_queue #(
      .CFG(CFG)
  ) u_job_queue (
      .clk           (clk),
      .rst_n         (reset_n),
      .ctrl          (ctrl),
      .sf_pulse      (sf_pulse),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .armed_valid   (armed_valid),
      .armed         (armed),
      .kill_valid    (kill_valid),
      .kill          (kill),
      .job_done_valid(job_done_valid),
      .job_done      (job_done),
      .group_free    (group_free),
      .dispatch_valid(dispatch_valid),
      .dispatch_ready(dispatch_ready),
      .dispatch      (dispatch),
      .claim_valid   (claim_valid[CLAIM_JOB_QUEUE]),
      .claim_ready   (claim_ready[CLAIM_JOB_QUEUE]),
      .claim         (claim[CLAIM_JOB_QUEUE])
  );

  rbd_ldpc_decoder #(
      .CFG(CFG)
  ) u_ldpc_decoder (
      .clk                 (clk),
      .rst_n               (reset_n),
      .ctrl                (ctrl),
      .dispatch_valid      (dispatch_valid),
      .dispatch_ready      (dispatch_ready),
      .dispatch            (dispatch),
      .group_free          (group_free),
      .job_done_valid      (job_done_valid),
      .job_done            (job_done),
      .load_req_valid      (load_req_valid),
      .load_req_ready      (load_req_ready),
      .load_req            (load_req),
      .load_rsp_valid      (load_rsp_valid),
      .load_rsp            (load_rsp),
      .region_release_valid(region_release_valid[REGION_LLR]),
      .region_release_ready(region_release_ready[REGION_LLR]),
      .region_release      (region_release[REGION_LLR]),
      .dec_valid           (dec_valid),
      .dec_ready           (dec_ready),
      .dec                 (dec),
      .metric_valid        (metric_valid[METRIC_DECODER]),
      .metric_ready        (metric_ready[METRIC_DECODER]),
      .metric              (metric[METRIC_DECODER]),
      .claim_valid         (claim_valid[CLAIM_DECODER]),
      .claim_ready         (claim_ready[CLAIM_DECODER]),
      .claim               (claim[CLAIM_DECODER]),
      .mem_event_valid     (mem_event_valid[MEMPORT_DECODER]),
      .mem_event_ready     (mem_event_ready[MEMPORT_DECODER]),
      .mem_event           (mem_event[MEMPORT_DECODER]),
      .mem_event_lost      (mem_event_lost[MEMPORT_DECODER]),
      .kill_valid          (kill_valid),
      .kill                (kill),
      .sweep_done          (decoder_sweep_done)
  );

  // ==========================================================================
  // CRC, framing and reports
  // ==========================================================================

  rbd_crc_framer #(
      .CFG(CFG)
  ) u_crc_framer (
      .clk            (clk),
      .rst_n          (reset_n),
      .dec_valid      (dec_valid),
      .dec_ready      (dec_ready),
      .dec            (dec),
      .kill_valid     (kill_valid),
      .kill           (kill),
      .claim_valid    (claim_valid[CLAIM_FRAMER]),
      .claim_ready    (claim_ready[CLAIM_FRAMER]),
      .claim_committed(claim_committed[CLAIM_FRAMER]),
      .claim          (claim[CLAIM_FRAMER]),
      .status_valid   (status_valid),
      .status_ready   (status_ready),
      .status         (status),
      .stream_full    (stream_full),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser)
  );

  rbd_report #(
      .CFG         (CFG),
      .METRIC_PORTS(METRIC_PORTS)
  ) u_report (
      .clk                (clk),
      .rst_n              (reset_n),
      .commit_valid       (commit_valid),
      .commit_ready       (commit_ready),
      .commit             (commit),
      .ctx_start_valid    (ctx_start_valid),
      .ctx_start          (ctx_start),
      .metric_valid       (metric_valid),
      .metric_ready       (metric_ready),
      .metric             (metric),
      .status_valid       (status_valid),
      .status_ready       (status_ready),
      .status             (status),
      .stream_full        (stream_full),
      .noise_ref          (noise_ref_packed),
      .noise_ref_valid    (noise_ref_valid),
      .report_rd_valid    (report_rd_valid),
      .report_rd_status   (report_rd_status),
      .report_rd_index    (report_rd_index),
      .report_rd_rsp_valid(report_rd_rsp_valid),
      .report_rd_rsp_data (report_rd_rsp_data),
      .status_level       (status_level),
      .status_overflow    (status_overflow),
      .status_lost_count  (status_lost_count),
      .stream_lost_count  (stream_lost_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic m_axis_stalled;

  always_ff @(posedge clk or negedge reset_n) begin
    if (!reset_n) begin
      m_axis_stalled <= 1'b0;
    end else begin
      m_axis_stalled <= m_axis_tvalid && !m_axis_tready;
    end
  end

  // Output beats hold until accepted
  a_m_axis_hold :
  assert property (@(posedge clk) disable iff (!reset_n) m_axis_stalled |-> m_axis_tvalid);
  a_m_axis_stable :
  assert property (@(posedge clk) disable iff (!reset_n) m_axis_stalled |-> $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}
  ));
  a_m_axis_status_last :
  assert property (@(posedge clk) disable iff (!reset_n)
      m_axis_tvalid && m_axis_tuser |-> m_axis_tlast);

  // Nothing accepted before the sweep ends. The check starts at the release
  // of rst_n, because the state before the first clock is unknown.
  a_no_sample_before_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_done |-> !s_axis_tready);
  a_no_apb_before_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_done |-> !pready);
`endif

endmodule
