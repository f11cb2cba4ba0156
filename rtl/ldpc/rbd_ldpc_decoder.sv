// ============================================================================
// rbd_ldpc_decoder.sv : layered min-sum decoder for base graph 2
// ============================================================================

module rbd_ldpc_decoder
  import rbd_pkg::*;
  import rbd_ldpc_pkg::*;
#(
    parameter rbd_cfg_t CFG = RBD_CFG_DEFAULT,
    parameter type dispatch_t = rbd_pkg::rbd_dispatch_t,
    parameter type load_req_t = rbd_pkg::rbd_llr_load_req_t,
    parameter type load_rsp_t = rbd_pkg::rbd_llr_load_rsp_t,
    parameter type region_t = rbd_pkg::rbd_region_t,
    parameter type dec_t = rbd_pkg::rbd_dec_beat_t,
    parameter type job_done_t = rbd_pkg::rbd_job_done_t,
    parameter type metric_t = rbd_pkg::rbd_metric_t,
    parameter type claim_t = rbd_pkg::rbd_claim_t,
    parameter type mem_event_t = rbd_pkg::rbd_mem_event_t,
    parameter type kill_t = rbd_pkg::rbd_kill_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  rbd_ctrl_t                       ctrl,
    // jobs
    input  logic                            dispatch_valid,
    output logic                            dispatch_ready,
    input  dispatch_t                       dispatch,
    output logic       [        GROUPS-1:0] group_free,
    output logic                            job_done_valid,
    output job_done_t                       job_done,
    // LLR pool
    output logic                            load_req_valid,
    input  logic                            load_req_ready,
    output load_req_t                       load_req,
    input  logic                            load_rsp_valid,
    input  load_rsp_t                       load_rsp,
    output logic                            region_release_valid,
    input  logic                            region_release_ready,
    output region_t                         region_release,
    // results
    output logic                            dec_valid,
    input  logic                            dec_ready,
    output dec_t                            dec,
    output logic                            metric_valid,
    input  logic                            metric_ready,
    output metric_t                         metric,
    output logic                            claim_valid,
    input  logic                            claim_ready,
    output claim_t                          claim,
    output logic                            mem_event_valid,
    input  logic                            mem_event_ready,
    output mem_event_t                      mem_event,
    output logic       [DECODER_LOST_W-1:0] mem_event_lost,
    // context kill
    input  logic                            kill_valid,
    input  kill_t                           kill,
    output logic                            sweep_done
);

  localparam int RECORDS = GROUPS * SLOTS;
  localparam int RECORD_W = $clog2(RECORDS);
  localparam int SEQ_W = 8;
  localparam int SINGLE_MAX = GROUP_LANES;
  localparam int PAIR_MAX = 2 * GROUP_LANES;
  localparam logic [ZC_W-1:0] SINGLE_ZC_MAX = ZC_W'(unsigned'(SINGLE_MAX));
  localparam logic [GROUPS-1:0] LOW_PAIR = 4'b0011;
  localparam logic [GROUPS-1:0] HIGH_PAIR = 4'b1100;
  localparam logic [GROUPS-1:0] ONE_GROUP = 4'b0001;
  localparam logic [ZC_W-1:0] PAIR_ZC_MAX = ZC_W'(unsigned'(PAIR_MAX));

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_LOAD,
    JOB_READY,
    JOB_RUN,
    JOB_ENDED,
    JOB_CLAIM
  } phase_e;

  typedef struct packed {
    phase_e             phase;
    dispatch_t          dispatch;
    logic [GROUP_W-1:0] leader;
    logic [GROUPS-1:0]  members;
    logic [GROUPS-1:0]  slots;
    logic [1:0]         span;
    logic [SEQ_W-1:0]   seq;
    logic               emit;
    logic               converged;
    logic [ITER_W-1:0]  iterations;
    logic               claim_pending;
    rbd_reason_e        claim_reason;
  } record_t;

  record_t [RECORDS-1:0]            records;
  logic                             alive;
  logic    [  SEQ_W-1:0]            next_seq;

  // ==========================================================================
  // Slot occupancy
  // ==========================================================================

  logic    [ GROUPS-1:0][SLOTS-1:0] owned;
  logic    [ GROUPS-1:0]            free_slot;

  always_comb begin
    owned = '0;
    for (int index = 0; index < RECORDS; index++) begin
      for (int group = 0; group < GROUPS; group++) begin
        if (records[index].phase != JOB_IDLE && records[index].members[group]) begin
          owned[group][records[index].slots[group]] = 1'b1;
        end
      end
    end
    for (int group = 0; group < GROUPS; group++) begin
      group_free[group] = alive && !(owned[group][0] && owned[group][1]);
      free_slot[group]  = owned[group][0];
    end
  end

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  logic [         1:0] new_span;
  logic [ GROUP_W-1:0] new_leader;
  logic [  GROUPS-1:0] new_members;
  logic [RECORD_W-1:0] new_record;
  logic                loader_idle;
  logic                accept;

  always_comb begin
    if (dispatch.job.code.zc > PAIR_ZC_MAX) begin
      new_span    = 2'd2;
      new_leader  = '0;
      new_members = '1;
    end else if (dispatch.job.code.zc > SINGLE_ZC_MAX) begin
      new_span    = 2'd1;
      new_leader  = {dispatch.group[1], 1'b0};
      new_members = dispatch.group[1] ? HIGH_PAIR : LOW_PAIR;
    end else begin
      new_span    = 2'd0;
      new_leader  = dispatch.group;
      new_members = ONE_GROUP << dispatch.group;
    end
    new_record = {new_leader, free_slot[new_leader]};
  end

  assign dispatch_ready = alive && loader_idle && &(group_free | ~new_members);
  assign accept         = dispatch_valid && dispatch_ready;

  // ==========================================================================
  // Loader
  // ==========================================================================

  logic [RECORD_W-1:0]                             load_record;
  logic                                            load_done;
  logic                                            load_failed;
  logic                                            load_abort;
  logic [  GROUPS-1:0]                             load_write_valid;
  logic [  GROUPS-1:0]                             load_write_slot;
  logic [COLUMN_W-1:0]                             load_write_column;
  logic [  GROUPS-1:0][GROUP_LANES-1:0][APP_W-1:0] load_write_data;

  assign load_abort = kill_valid && records[load_record].phase == JOB_LOAD &&
      records[load_record].dispatch.job.tag == kill.tag;

  rbd_ldpc_loader #(
      .CFG(CFG)
  ) u_loader (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (accept),
      .start_job           (dispatch.job),
      .start_leader        (new_leader),
      .start_members       (new_members),
      .start_slots         (free_slot),
      .cancel              (load_abort),
      .idle                (loader_idle),
      .done                (load_done),
      .failed              (load_failed),
      .load_req_valid      (load_req_valid),
      .load_req_ready      (load_req_ready),
      .load_req            (load_req),
      .load_rsp_valid      (load_rsp_valid),
      .load_rsp            (load_rsp),
      .region_release_valid(region_release_valid),
      .region_release_ready(region_release_ready),
      .region_release      (region_release),
      .write_valid         (load_write_valid),
      .write_slot          (load_write_slot),
      .write_column        (load_write_column),
      .write_data          (load_write_data)
  );

  // ==========================================================================
  // Decode start
  // ==========================================================================

  logic            [  GROUPS-1:0] assigned;
  rbd_ldpc_place_t [  GROUPS-1:0] place;
  logic            [  GROUPS-1:0] ctrl_busy;
  logic            [ RECORDS-1:0] eligible;
  logic                           launch;
  logic            [RECORD_W-1:0] launch_record;
  record_t                        launch_job;

  // A job starts only when no older ready job shares one of its groups, so a
  // ganged job cannot be passed over forever by single-group jobs
  always_comb begin
    for (int index = 0; index < RECORDS; index++) begin
      logic older_waiting;
      older_waiting = 1'b0;
      for (int other = 0; other < RECORDS; other++) begin
        if (other != index && records[other].phase == JOB_READY &&
            |(records[other].members & records[index].members) &&
            $signed(
                records[other].seq - records[index].seq
            ) < 0) begin
          older_waiting = 1'b1;
        end
      end
      eligible[index] = records[index].phase == JOB_READY && !older_waiting &&
          !(|(assigned & records[index].members)) && !ctrl_busy[records[index].leader];
    end
    launch        = 1'b0;
    launch_record = '0;
    for (int index = RECORDS - 1; index >= 0; index--) begin
      if (eligible[index]) begin
        launch        = 1'b1;
        launch_record = RECORD_W'(unsigned'(index));
      end
    end
    launch_job = records[launch_record];
  end

  // ==========================================================================
  // Layer controllers
  // ==========================================================================

  rbd_ldpc_bundle_t [GROUPS-1:0]               leader_bundle;
  logic             [GROUPS-1:0]               ctrl_start;
  logic             [GROUPS-1:0]               ctrl_abort;
  logic             [GROUPS-1:0]               ctrl_done;
  logic             [GROUPS-1:0]               ctrl_error;
  logic             [GROUPS-1:0]               ctrl_converged;
  logic             [GROUPS-1:0][  ITER_W-1:0] ctrl_iterations;
  logic             [GROUPS-1:0][RECORD_W-1:0] run_record;
  logic             [GROUPS-1:0]               gang_layer_valid;
  logic             [GROUPS-1:0]               gang_parity_fail;
  logic             [GROUPS-1:0]               gang_change;
  logic             [GROUPS-1:0]               gang_error;
  logic             [GROUPS-1:0]               layer_valid;
  logic             [GROUPS-1:0]               layer_parity_fail;
  logic             [GROUPS-1:0]               layer_change;
  logic             [GROUPS-1:0]               decode_error;

  always_comb begin
    for (int leader = 0; leader < GROUPS; leader++) begin
      gang_layer_valid[leader] = 1'b0;
      gang_parity_fail[leader] = 1'b0;
      gang_change[leader]      = 1'b0;
      gang_error[leader]       = 1'b0;
      for (int group = 0; group < GROUPS; group++) begin
        if (assigned[group] && 32'(place[group].leader) == unsigned'(leader)) begin
          gang_layer_valid[leader] = gang_layer_valid[leader] | layer_valid[group];
          gang_parity_fail[leader] = gang_parity_fail[leader] | layer_parity_fail[group];
          gang_change[leader]      = gang_change[leader] | layer_change[group];
          gang_error[leader]       = gang_error[leader] | decode_error[group];
        end
      end
      ctrl_start[leader] = launch && 32'(launch_job.leader) == unsigned'(leader);
      ctrl_abort[leader] = kill_valid && records[run_record[leader]].phase == JOB_RUN &&
          32'(records[run_record[leader]].leader) == unsigned'(leader) &&
          records[run_record[leader]].dispatch.job.tag == kill.tag;
    end
  end

  for (genvar leader = 0; leader < GROUPS; leader++) begin : g_ctrl
    rbd_ldpc_ctrl #(
        .CFG(CFG)
    ) u_ctrl (
        .clk              (clk),
        .rst_n            (rst_n),
        .start            (ctrl_start[leader]),
        .start_zc_index   (launch_job.dispatch.job.code.zc_index),
        .start_zc         (launch_job.dispatch.job.code.zc),
        .start_rows       (launch_job.dispatch.job.code.rows),
        .start_iter_cap   (launch_job.dispatch.iter_cap),
        .start_norm_factor(ctrl.norm_factor),
        .cancel           (ctrl_abort[leader]),
        .layer_valid      (gang_layer_valid[leader]),
        .layer_parity_fail(gang_parity_fail[leader]),
        .layer_change     (gang_change[leader]),
        .decode_error     (gang_error[leader]),
        .bundle           (leader_bundle[leader]),
        .busy             (ctrl_busy[leader]),
        .done             (ctrl_done[leader]),
        .done_error       (ctrl_error[leader]),
        .done_converged   (ctrl_converged[leader]),
        .done_iterations  (ctrl_iterations[leader])
    );
  end

  // ==========================================================================
  // Lane groups and shifters
  // ==========================================================================

  rbd_ldpc_bundle_t [  GROUPS-1:0]                             group_bundle;
  logic             [  GROUPS-1:0][GROUP_LANES-1:0][APP_W-1:0] forward_data;
  logic             [  GROUPS-1:0][    SHIFT_W-1:0]            forward_amount;
  logic             [  GROUPS-1:0][GROUP_LANES-1:0][APP_W-1:0] forward_shifted;
  logic             [  GROUPS-1:0][GROUP_LANES-1:0][APP_W-1:0] back_data;
  logic             [  GROUPS-1:0][    SHIFT_W-1:0]            back_amount;
  logic             [  GROUPS-1:0][GROUP_LANES-1:0][APP_W-1:0] back_shifted;
  logic             [  GROUPS-1:0][            1:0]            span;
  logic             [  GROUPS-1:0][       ZC_W-1:0]            length;
  logic             [  GROUPS-1:0]                             out_read_valid;
  logic             [  GROUPS-1:0]                             out_read_slot;
  logic             [COLUMN_W-1:0]                             out_read_column;
  logic             [  GROUPS-1:0][GROUP_LANES-1:0][APP_W-1:0] out_data;
  logic             [  GROUPS-1:0]                             out_error;
  logic             [  GROUPS-1:0]                             event_valid;
  rbd_mem_event_t   [  GROUPS-1:0]                             event_data;
  logic             [  GROUPS-1:0][   MERGED_W-1:0]            event_merged;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_bundle[group] = assigned[group] ? leader_bundle[place[group].leader] : '0;
      span[group]         = place[group].span;
      length[group]       = place[group].zc;
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    rbd_ldpc_group #(
        .CFG(CFG)
    ) u_group (
        .clk              (clk),
        .rst_n            (rst_n),
        .place            (place[group]),
        .bundle           (group_bundle[group]),
        .load_valid       (load_write_valid[group]),
        .load_slot        (load_write_slot[group]),
        .load_column      (load_write_column),
        .load_data        (load_write_data[group]),
        .out_read_valid   (out_read_valid[group]),
        .out_read_slot    (out_read_slot[group]),
        .out_read_column  (out_read_column),
        .out_data         (out_data[group]),
        .out_error        (out_error[group]),
        .forward_data     (forward_data[group]),
        .forward_amount   (forward_amount[group]),
        .forward_shifted  (forward_shifted[group]),
        .back_data        (back_data[group]),
        .back_amount      (back_amount[group]),
        .back_shifted     (back_shifted[group]),
        .layer_valid      (layer_valid[group]),
        .layer_parity_fail(layer_parity_fail[group]),
        .layer_change     (layer_change[group]),
        .decode_error     (decode_error[group]),
        .event_valid      (event_valid[group]),
        .event_data       (event_data[group]),
        .event_merged     (event_merged[group])
    );
  end

  rbd_ldpc_shift_net #(
      .CFG(CFG)
  ) u_forward (
      .in_data (forward_data),
      .span    (span),
      .length  (length),
      .amount  (forward_amount),
      .out_data(forward_shifted)
  );

  rbd_ldpc_shift_net #(
      .CFG(CFG)
  ) u_back (
      .in_data (back_data),
      .span    (span),
      .length  (length),
      .amount  (back_amount),
      .out_data(back_shifted)
  );

  // ==========================================================================
  // Output
  // ==========================================================================

  logic    [ RECORDS-1:0] ended;
  logic    [ RECORDS-1:0] pick;
  logic    [RECORD_W-1:0] pick_index;
  logic                   output_idle;
  logic                   output_done;
  logic                   output_error;
  logic                   output_start;
  logic    [RECORD_W-1:0] output_record;
  record_t                output_job;

  always_comb begin
    for (int index = 0; index < RECORDS; index++) begin
      ended[index] = records[index].phase == JOB_ENDED;
    end
  end

  rbd_rr_arbiter #(
      .N(RECORDS)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ended),
      .advance    (output_start),
      .grant      (pick),
      .grant_index(pick_index)
  );

  assign output_start = output_idle && |ended && !output_done;
  assign output_job   = records[pick_index];

  rbd_ldpc_output #(
      .CFG       (CFG),
      .dec_t     (dec_t),
      .metric_t  (metric_t),
      .job_done_t(job_done_t)
  ) u_output (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (output_start),
      .start_emit      (output_job.emit),
      .start_tag       (output_job.dispatch.job.tag),
      .start_carrier   (output_job.dispatch.job.carrier),
      .start_k_prime   (output_job.dispatch.job.code.k_prime),
      .start_zc        (output_job.dispatch.job.code.zc),
      .start_leader    (output_job.leader),
      .start_members   (output_job.members),
      .start_slots     (output_job.slots),
      .start_converged (output_job.converged),
      .start_reason    (output_job.dispatch.cap_reason),
      .start_iterations(output_job.iterations),
      .kill_valid      (kill_valid),
      .kill_tag        (kill.tag),
      .idle            (output_idle),
      .done            (output_done),
      .read_error      (output_error),
      .read_valid      (out_read_valid),
      .read_slot       (out_read_slot),
      .read_column     (out_read_column),
      .read_data       (out_data),
      .read_data_error (out_error),
      .metric_valid    (metric_valid),
      .metric_ready    (metric_ready),
      .metric          (metric),
      .dec_valid       (dec_valid),
      .dec_ready       (dec_ready),
      .dec             (dec),
      .job_done_valid  (job_done_valid),
      .job_done        (job_done)
  );

  // ==========================================================================
  // Job records
  // ==========================================================================

  logic                claim_pick;
  logic [RECORD_W-1:0] claim_index;

  always_comb begin
    claim_pick  = 1'b0;
    claim_index = '0;
    for (int index = RECORDS - 1; index >= 0; index--) begin
      if (records[index].claim_pending) begin
        claim_pick  = 1'b1;
        claim_index = RECORD_W'(unsigned'(index));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records       <= '0;
      alive         <= 1'b0;
      next_seq      <= '0;
      load_record   <= '0;
      output_record <= '0;
      run_record    <= '0;
      assigned      <= '0;
      place         <= '0;
      claim_valid   <= 1'b0;
      claim         <= '0;
    end else begin
      alive <= 1'b1;

      // New job
      if (accept) begin
        records[new_record] <= '{
            phase: JOB_LOAD,
            dispatch: dispatch,
            leader: new_leader,
            members: new_members,
            slots: free_slot,
            span: new_span,
            seq: next_seq,
            emit: 1'b0,
            converged: 1'b0,
            iterations: '0,
            claim_pending: 1'b0,
            claim_reason: RSN_NONE
        };
        next_seq <= next_seq + 1'b1;
        load_record <= new_record;
      end

      // Load finished
      if (load_done && !load_abort) records[load_record].phase <= JOB_READY;
      if (load_failed && !load_abort) begin
        records[load_record].phase         <= JOB_ENDED;
        records[load_record].claim_pending <= 1'b1;
        records[load_record].claim_reason  <= RSN_LLR_ECC;
      end

      // Decode start
      if (launch) begin
        records[launch_record].phase  <= JOB_RUN;
        run_record[launch_job.leader] <= launch_record;
        for (int group = 0; group < GROUPS; group++) begin
          if (launch_job.members[group]) begin
            assigned[group] <= 1'b1;
            place[group] <= '{
                slot: launch_job.slots[group],
                leader: launch_job.leader,
                member: GROUP_W'(unsigned'(group)) - launch_job.leader,
                span: launch_job.span,
                zc: launch_job.dispatch.job.code.zc
            };
          end
        end
      end

      // Groups stay assigned until their controller has flushed them
      for (int group = 0; group < GROUPS; group++) begin
        if (assigned[group] && !ctrl_busy[place[group].leader] &&
            !(launch && launch_job.members[group])) begin
          assigned[group] <= 1'b0;
        end
      end

      // Decode finished
      for (int leader = 0; leader < GROUPS; leader++) begin
        if (ctrl_done[leader]) begin
          records[run_record[leader]].phase      <= JOB_ENDED;
          records[run_record[leader]].emit       <= !ctrl_error[leader];
          records[run_record[leader]].converged  <= ctrl_converged[leader];
          records[run_record[leader]].iterations <= ctrl_iterations[leader];
          if (ctrl_error[leader]) begin
            records[run_record[leader]].claim_pending <= 1'b1;
            records[run_record[leader]].claim_reason  <= RSN_DECODER_ECC;
          end
        end
      end

      // Output
      if (output_start) begin
        records[pick_index].phase <= JOB_CLAIM;
        output_record             <= pick_index;
      end
      if (output_error) begin
        records[output_record].claim_pending <= 1'b1;
        records[output_record].claim_reason  <= RSN_DECODER_ECC;
      end

      // Claims
      if (claim_valid && claim_ready) claim_valid <= 1'b0;
      if (claim_pick && (!claim_valid || claim_ready)) begin
        claim_valid <= 1'b1;
        claim <= '{
            tag: records[claim_index].dispatch.job.tag,
            outcome: OUT_MEM_ERROR,
            reason: records[claim_index].claim_reason
        };
        records[claim_index].claim_pending <= 1'b0;
      end

      // A record is free once it has left the output and its claim is out
      for (int index = 0; index < RECORDS; index++) begin
        if (records[index].phase == JOB_CLAIM && !records[index].claim_pending &&
            !(32'(output_record) == unsigned'(index) && !output_idle) &&
            !(output_start && 32'(pick_index) == unsigned'(index))) begin
          records[index].phase <= JOB_IDLE;
        end
      end

      // Kill
      if (kill_valid) begin
        for (int index = 0; index < RECORDS; index++) begin
          if (records[index].dispatch.job.tag == kill.tag &&
              (records[index].phase == JOB_LOAD || records[index].phase == JOB_READY ||
               records[index].phase == JOB_RUN || records[index].phase == JOB_ENDED) &&
              !(output_start && 32'(pick_index) == unsigned'(index))) begin
            records[index].phase      <= JOB_ENDED;
            records[index].emit       <= 1'b0;
            records[index].iterations <= '0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Memory events
  // ==========================================================================

  // Each group's event waits in its own register, so events that several
  // groups raise in one clock all reach the log. An event from a group whose
  // register is still full is dropped and counted on mem_event_lost, as are
  // the bad words that a group merged into its event.
  logic       [ GROUPS-1:0] held_valid;
  mem_event_t [ GROUPS-1:0] held_event;
  logic       [ GROUPS-1:0] held_grant;
  logic       [GROUP_W-1:0] held_pick;
  logic                     held_take;

  assign held_take = |held_valid && (!mem_event_valid || mem_event_ready);

  // An output read is charged to the job on the output, any other read to
  // the job that the group decodes. The group registers its error flags
  // before it forms the event, so both tags are delayed by one clock to
  // match.
  localparam logic [15:0] EVENT_OUTPUT = 16'd3;

  rbd_tag_t [GROUPS-1:0] run_tag;
  rbd_tag_t              output_tag;
  rbd_tag_t [GROUPS-1:0] event_tag;

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      run_tag[group] <= records[run_record[place[group].leader]].dispatch.job.tag;
    end
    output_tag <= records[output_record].dispatch.job.tag;
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      event_tag[group] = event_data[group].address == EVENT_OUTPUT ? output_tag : run_tag[group];
    end
  end

  rbd_rr_arbiter #(
      .N(GROUPS)
  ) u_event_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (held_valid),
      .advance    (held_take),
      .grant      (held_grant),
      .grant_index(held_pick)
  );

  // Lost events
  logic [DECODER_LOST_W-1:0] lost_count;

  always_comb begin
    lost_count = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (event_valid[group]) begin
        lost_count += DECODER_LOST_W'(event_merged[group]);
        if (held_valid[group] && !(held_take && held_grant[group])) lost_count += 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid      <= '0;
      held_event      <= '0;
      mem_event_valid <= 1'b0;
      mem_event       <= '0;
      mem_event_lost  <= '0;
    end else begin
      mem_event_lost <= lost_count;
      if (mem_event_valid && mem_event_ready) mem_event_valid <= 1'b0;
      if (held_take) begin
        mem_event_valid       <= 1'b1;
        mem_event             <= held_event[held_pick];
        held_valid[held_pick] <= 1'b0;
      end
      for (int group = 0; group < GROUPS; group++) begin
        if (event_valid[group] && (!held_valid[group] || (held_take && held_grant[group]))) begin
          held_valid[group]              <= 1'b1;
          held_event[group]              <= event_data[group];
          held_event[group].address[3:2] <= 2'(unsigned'(group));
          held_event[group].tag          <= event_tag[group];
        end
      end
    end
  end

  // No sweep is needed: the loader writes every APP word before it is read,
  // and each check message row is written in the first iteration before its
  // first read
  assign sweep_done = alive;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> records[new_record].phase == JOB_IDLE);
  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_valid && !dispatch_ready |=> dispatch_valid && $stable(
      dispatch
  ));
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> dispatch.iter_cap != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_valid && !claim_ready |=> claim_valid && $stable(
      claim
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_event_valid && !mem_event_ready |=> mem_event_valid && $stable(
      mem_event
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      launch |-> !(|(assigned & launch_job.members)));
  assert property (@(posedge clk) disable iff (!rst_n) output_start |-> pick[pick_index]);
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(mem_event_lost) <= unsigned'(GROUP_READ_WORDS * GROUPS));
`endif

endmodule
