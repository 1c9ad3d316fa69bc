// Random stimulus for the block proof harnesses, run in Verilator with their
// concurrent assertions. Every harness keeps its inputs to its own rules, so
// the drivers only pick values that make the interesting cases common.
module fv_sim_block
  import cl_code_pkg::*;
  import cl_pkg::*;
  import cl_ldpc_pkg::*;
  import cl_valley_pkg::*;
  import cl_reg_pkg::*;
;

  localparam int unsigned Cycles = 200000;

  logic clk = 1'b0;
  int   seed;
  int   cycle = 0;

  function automatic cl_jobref_t small_owner();
    return '{job: cl_job_t'($urandom_range(0, 2)), gen: cl_gen_t'($urandom_range(0, 1))};
  endfunction

  // cl_soft_slots
  logic                 soft_tap_valid = 1'b0;
  cl_sense_tap_t        soft_tap = '0;
  logic                 soft_claim_valid = 1'b0;
  cl_soft_claim_t       soft_claim = '0;
  logic                 soft_release_valid = 1'b0;
  cl_soft_slot_t        soft_release = '0;
  logic                 soft_rd_req = 1'b0;
  cl_soft_slot_t        soft_rd_slot = '0;
  logic           [6:0] soft_rd_word = '0;
  logic           [2:0] soft_rd_planes = '0;

  fv_soft_slots u_soft (
      .clk_i          (clk),
      .tap_valid_i    (soft_tap_valid),
      .tap_i          (soft_tap),
      .claim_valid_i  (soft_claim_valid),
      .claim_i        (soft_claim),
      .release_valid_i(soft_release_valid),
      .release_i      (soft_release),
      .rd_req_i       (soft_rd_req),
      .rd_slot_i      (soft_rd_slot),
      .rd_word_i      (soft_rd_word),
      .rd_planes_i    (soft_rd_planes)
  );

  // cl_dmem_queue
  logic       queue_push_valid = 1'b0;
  logic [3:0] queue_push_data = '0;
  logic [1:0] queue_push_key = '0;
  logic       queue_pop_ready = 1'b0;
  logic       queue_kill_valid = 1'b0;
  logic [1:0] queue_kill_key = '0;
  logic       queue_restart = 1'b0;
  logic [2:0] queue_pick = '0;

  fv_dmem_queue u_queue (
      .clk_i       (clk),
      .restart_i   (queue_restart),
      .push_valid_i(queue_push_valid),
      .push_data_i (queue_push_data),
      .push_key_i  (queue_push_key),
      .pop_ready_i (queue_pop_ready),
      .kill_valid_i(queue_kill_valid),
      .kill_key_i  (queue_kill_key),
      .pick_i      (queue_pick)
  );

  // cl_dmem_queue with the hard queue's 64 RAM entries
  logic       hard_push_valid = 1'b0;
  logic [3:0] hard_push_data = '0;
  logic [1:0] hard_push_key = '0;
  logic       hard_pop_ready = 1'b0;
  logic       hard_kill_valid = 1'b0;
  logic [1:0] hard_kill_key = '0;
  logic       hard_restart = 1'b0;
  logic [6:0] hard_pick = '0;
  int         hard_pop_rate = 1;

  fv_dmem_queue #(
      .DEPTH    (64),
      .PICK_BITS(7)
  ) u_queue_hard (
      .clk_i       (clk),
      .restart_i   (hard_restart),
      .push_valid_i(hard_push_valid),
      .push_data_i (hard_push_data),
      .push_key_i  (hard_push_key),
      .pop_ready_i (hard_pop_ready),
      .kill_valid_i(hard_kill_valid),
      .kill_key_i  (hard_kill_key),
      .pick_i      (hard_pick)
  );

  // cl_dmem_dispatch
  cl_cfg_t                        dispatch_cfg = '0;
  logic                           dispatch_req_valid = 1'b0;
  cl_dec_req_t                    dispatch_req = '0;
  logic                           dispatch_evt_ready = 1'b0;
  logic                           dispatch_load_ready = 1'b0;
  logic                           dispatch_done_valid = 1'b0;
  cl_load_done_t                  dispatch_done = '0;
  logic          [CL_ENGINES-1:0] dispatch_start_ready = '0;
  logic                           dispatch_release_valid = 1'b0;
  cl_bank_t                       dispatch_release = '0;
  logic                           dispatch_log_ready = 1'b0;
  cl_abort_t                      dispatch_abort = '0;
  logic          [CL_ENGINES-1:0] dispatch_eng_ack = '0;

  fv_dmem_dispatch u_dispatch (
      .clk_i               (clk),
      .cfg_i               (dispatch_cfg),
      .dec_req_valid_i     (dispatch_req_valid),
      .dec_req_i           (dispatch_req),
      .dmem_evt_ready_i    (dispatch_evt_ready),
      .load_ready_i        (dispatch_load_ready),
      .load_done_valid_i   (dispatch_done_valid),
      .load_done_i         (dispatch_done),
      .eng_start_ready_i   (dispatch_start_ready),
      .bank_release_valid_i(dispatch_release_valid),
      .bank_release_i      (dispatch_release),
      .log_ready_i         (dispatch_log_ready),
      .inject_i            ('0),
      .abort_i             (dispatch_abort),
      .eng_abort_ack_i     (dispatch_eng_ack)
  );

  // cl_sched_abort
  logic          [23:0] abort_watchdog = '0;
  logic                 abort_req_valid = 1'b0;
  logic          [15:0] abort_req_tag = '0;
  logic                 abort_fetch_held = 1'b0;
  logic          [15:0] abort_fetch_tag = '0;
  logic                 abort_fetch_take = 1'b0;
  logic                 abort_open_valid = 1'b0;
  cl_job_t              abort_open_job = '0;
  logic          [15:0] abort_open_tag = '0;
  logic                 abort_close_valid = 1'b0;
  cl_job_t              abort_close_job = '0;
  logic                 abort_grant = 1'b0;
  logic          [ 1:0] abort_decide = '0;
  cl_jobref_t           abort_take_owner = '0;
  logic                 abort_hold = 1'b0;
  cl_abort_ack_t        abort_ack = '0;
  logic                 abort_done_grant = 1'b0;

  fv_sched_abort u_abort (
      .clk_i            (clk),
      .watchdog_i       (abort_watchdog),
      .abort_req_valid_i(abort_req_valid),
      .abort_req_tag_i  (abort_req_tag),
      .fetch_held_i     (abort_fetch_held),
      .fetch_tag_i      (abort_fetch_tag),
      .fetch_take_i     (abort_fetch_take),
      .open_valid_i     (abort_open_valid),
      .open_job_i       (abort_open_job),
      .open_tag_i       (abort_open_tag),
      .close_valid_i    (abort_close_valid),
      .close_job_i      (abort_close_job),
      .grant_i          (abort_grant),
      .decide_i         (abort_decide),
      .take_owner_i     (abort_take_owner),
      .hold_i           (abort_hold),
      .abort_ack_i      (abort_ack),
      .done_grant_i     (abort_done_grant)
  );

  // cl_ldpc_ctrl
  logic           ctrl_start = 1'b0;
  cl_iter_t       ctrl_limit = '0;
  logic           ctrl_abort = 1'b0;
  logic           ctrl_pass_read = 1'b0;
  cl_column_t     ctrl_pass_column = '0;
  logic           ctrl_init_write = 1'b0;
  cl_column_t     ctrl_init_column = '0;
  cl_emem_flags_t ctrl_uncorrected = '0;
  logic           ctrl_parity_fail = 1'b0;
  logic           ctrl_change = 1'b0;

  fv_ldpc_ctrl u_ctrl (
      .clk_i              (clk),
      .start_i            (ctrl_start),
      .iter_limit_i       (ctrl_limit),
      .abort_i            (ctrl_abort),
      .pass_read_i        (ctrl_pass_read),
      .pass_read_column_i (ctrl_pass_column),
      .init_write_i       (ctrl_init_write),
      .init_write_column_i(ctrl_init_column),
      .uncorrected_i      (ctrl_uncorrected),
      .parity_fail_i      (ctrl_parity_fail),
      .change_i           (ctrl_change)
  );

  // cl_axi_rd_buffer
  logic       rd_reserve = 1'b0;
  logic [1:0] rd_reserve_len = '0;
  logic       rd_reserve_last = 1'b0;
  logic       rd_beat_valid = 1'b0;
  logic [3:0] rd_beat_data = '0;
  logic       rd_beat_error = 1'b0;
  logic       rd_data_ready = 1'b0;
  logic       rd_restart = 1'b0;
  logic [3:0] rd_pick = '0;

  fv_axi_rd_buffer u_rd (
      .clk_i         (clk),
      .restart_i     (rd_restart),
      .reserve_i     (rd_reserve),
      .reserve_len_i (rd_reserve_len),
      .reserve_last_i(rd_reserve_last),
      .beat_valid_i  (rd_beat_valid),
      .beat_data_i   (rd_beat_data),
      .beat_error_i  (rd_beat_error),
      .data_ready_i  (rd_data_ready),
      .pick_i        (rd_pick)
  );

  // cl_axi_wr_buffer
  logic       wr_live = 1'b0;
  logic       wr_data_valid = 1'b0;
  logic [3:0] wr_data = '0;
  logic       wr_claim = 1'b0;
  logic [1:0] wr_claim_len = '0;
  logic       wr_fetch = 1'b0;
  logic       wr_read = 1'b0;
  logic       wr_restart = 1'b0;
  logic [3:0] wr_pick = '0;

  fv_axi_wr_buffer u_wr (
      .clk_i       (clk),
      .restart_i   (wr_restart),
      .live_i      (wr_live),
      .data_valid_i(wr_data_valid),
      .data_i      (wr_data),
      .claim_i     (wr_claim),
      .claim_len_i (wr_claim_len),
      .fetch_i     (wr_fetch),
      .read_i      (wr_read),
      .pick_i      (wr_pick)
  );

  // cl_axi_wr
  logic                     axi_awready = 1'b0;
  logic                     axi_wready = 1'b0;
  logic                     axi_bvalid = 1'b0;
  logic                     axi_bid = 1'b0;
  logic                     axi_berror = 1'b0;
  logic [CL_WR_CLIENTS-1:0] axi_req_valid = '0;
  logic [             11:0] axi_req_addr        [CL_WR_CLIENTS] = '{default: '0};
  logic [              1:0] axi_req_beats       [CL_WR_CLIENTS] = '{default: '0};
  logic [CL_WR_CLIENTS-1:0] axi_data_valid = '0;
  logic [CL_WR_CLIENTS-1:0] axi_resp_ready = '0;
  logic                     axi_hold_b = 1'b0;
  logic [CL_WR_CLIENTS-1:0] axi_allow = '0;
  logic [              3:0] axi_pick = '0;

  fv_axi_wr u_axi_wr (
      .clk_i              (clk),
      .m_axi_awready_i    (axi_awready),
      .m_axi_wready_i     (axi_wready),
      .m_axi_bvalid_i     (axi_bvalid),
      .m_axi_bid_i        (axi_bid),
      .m_axi_bresp_error_i(axi_berror),
      .wr_req_valid_i     (axi_req_valid),
      .wr_req_addr_i      (axi_req_addr),
      .wr_req_beats_i     (axi_req_beats),
      .wr_data_valid_i    (axi_data_valid),
      .wr_resp_ready_i    (axi_resp_ready),
      .hold_b_i           (axi_hold_b),
      .allow_i            (axi_allow),
      .pick_i             (axi_pick)
  );

  // cl_vref_search, a search alone and one behind another
  logic                                       vref_restart = 1'b0;
  logic                                       vref_behind_restart = 1'b0;
  cl_count_t        [CL_SWEEP_SENSES_MAX-1:0] vref_ones = '0;
  cl_valley_req_t                             vref_request = '0;
  cl_count_t        [CL_SWEEP_SENSES_MAX-1:0] vref_lead_ones = '0;
  cl_valley_req_t                             vref_lead_request = '0;
  cl_valley_sweep_t                           vref_sweep = '0;

  fv_vref_search u_vref (
      .clk_i         (clk),
      .restart_i     (vref_restart),
      .ones_i        (vref_ones),
      .request_i     (vref_request),
      .lead_ones_i   ('0),
      .lead_request_i('0),
      .sweep_i       (vref_sweep)
  );

  fv_vref_search #(
      .BEHIND(1'b1)
  ) u_vref_behind (
      .clk_i         (clk),
      .restart_i     (vref_behind_restart),
      .ones_i        (vref_ones),
      .request_i     (vref_request),
      .lead_ones_i   (vref_lead_ones),
      .lead_request_i(vref_lead_request),
      .sweep_i       (vref_sweep)
  );

  // cl_regs_log with five sources
  localparam int unsigned LogSources = 5;

  logic                            errlog_restart = 1'b0;
  logic                            errlog_live = 1'b0;
  logic           [LogSources-1:0] errlog_offer = '0;
  cl_log_t        [LogSources-1:0] errlog_entry = '0;
  logic           [LogSources-1:0] errlog_valid_flip = '0;
  cl_log_t        [LogSources-1:0] errlog_entry_flip = '0;
  logic                            errlog_access_valid = 1'b0;
  cl_reg_access_t                  errlog_access = '0;
  logic           [LogSources-1:0] errlog_pick = '0;
  int                              errlog_read_rate = 8;
  int                              errlog_burst_rate = 2;

  fv_regs_log #(
      .SOURCES(LogSources)
  ) u_errlog (
      .clk_i             (clk),
      .restart_i         (errlog_restart),
      .live_i            (errlog_live),
      .offer_i           (errlog_offer),
      .entry_i           (errlog_entry),
      .other_valid_flip_i(errlog_valid_flip),
      .other_entry_flip_i(errlog_entry_flip),
      .access_valid_i    (errlog_access_valid),
      .access_i          (errlog_access),
      .pick_i            (errlog_pick)
  );

  // cl_xor_list
  logic            xor_restart = 1'b0;
  logic            xor_start = 1'b0;
  logic            xor_start_acc = 1'b0;
  logic     [31:0] xor_start_addr = '0;
  logic     [ 4:0] xor_start_members = '0;
  logic     [ 1:0] xor_stop = '0;
  logic     [ 1:0] xor_free = '0;
  logic     [ 1:0] xor_member_end = '0;
  logic            xor_req_ready = 1'b0;
  logic            xor_beat_valid = 1'b0;
  cl_beat_t        xor_beat = '0;
  logic            xor_beat_error = 1'b0;
  logic            xor_evt_ready = 1'b0;
  logic            xor_pick_acc = 1'b0;
  logic     [ 4:0] xor_pick_member = '0;
  int              xor_end_rate = 4;
  int              xor_evt_rate = 8;

  fv_xor_list u_xor_list (
      .clk_i          (clk),
      .restart_i      (xor_restart),
      .start_i        (xor_start),
      .start_acc_i    (xor_start_acc),
      .start_addr_i   (xor_start_addr),
      .start_members_i(xor_start_members),
      .stop_i         (xor_stop),
      .free_i         (xor_free),
      .member_end_i   (xor_member_end),
      .req_ready_i    (xor_req_ready),
      .beat_valid_i   (xor_beat_valid),
      .beat_i         (xor_beat),
      .beat_error_i   (xor_beat_error),
      .evt_ready_i    (xor_evt_ready),
      .pick_acc_i     (xor_pick_acc),
      .pick_member_i  (xor_pick_member)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
  end

  always #5 clk = !clk;

  // Events that show the properties were exercised
  int soft_writes = 0;
  int queue_kills = 0;
  int hard_picks = 0;
  int hard_full = 0;
  int dispatch_loads = 0;
  int abort_completions = 0;
  int ctrl_aborts = 0;
  int rd_picks = 0;
  int wr_picks = 0;
  int write_responses = 0;
  int w_marks = 0;
  int vref_searches = 0;
  int vref_behind_searches = 0;
  int vref_ties = 0;
  int errlog_all_accepted = 0;
  int errlog_all_held = 0;
  int errlog_tracked = 0;
  int errlog_drops = 0;
  int errlog_probes = 0;
  int errlog_longest_wait = 0;
  int xor_records = 0;
  int xor_list_errors = 0;
  int xor_picks = 0;
  int xor_beyond = 0;
  int xor_held_back = 0;
  int xor_stopped_ends = 0;

  always @(posedge clk) begin
    if (u_soft.write != '0) soft_writes++;
    if (u_queue.pick_pop && u_queue.seen_killed_q) queue_kills++;
    if (u_queue_hard.pick_pop) hard_picks++;
    if (u_queue_hard.push_valid_i && !u_queue_hard.push_ready) hard_full++;
    if (u_dispatch.load_take) dispatch_loads++;
    if (u_abort.done_grant) abort_completions++;
    if (u_ctrl.abort) ctrl_aborts++;
    if (u_rd.pop && (u_rd.beats_out_q == 5'(u_rd.pick_q))) rd_picks++;
    if (u_wr.pick_read_q) wr_picks++;
    if ((u_axi_wr.resp_valid & u_axi_wr.wr_resp_ready_i) != '0) write_responses++;
    if (u_axi_wr.w_take && u_axi_wr.wdata[0]) w_marks++;
    if (u_vref.rst_ni && u_vref.response_due) begin
      logic tied;
      tied = 1'b0;
      for (int slot = 0; slot < u_vref.levels; slot++) begin
        for (int k = 0; k < CL_VALLEY_BINS; k++) begin
          if ((k != u_vref.best_of[slot][CL_VALLEY_BINS])
              && (u_vref.smoothed[slot][k] == u_vref.smoothed[slot][u_vref.best_of[slot][CL_VALLEY_BINS]]))
            tied = 1'b1;
        end
      end
      vref_searches++;
      if (tied) vref_ties++;
    end
    if (u_vref_behind.rst_ni && u_vref_behind.response_due) vref_behind_searches++;
    if (u_errlog.rst_ni) begin
      if (&u_errlog.accept) errlog_all_accepted++;
      if (&u_errlog.pending_q) errlog_all_held++;
      if (u_errlog.tracked_out) errlog_tracked++;
      if (u_errlog.drop) errlog_drops++;
      if (u_errlog.matched_q && (u_errlog.other_valid_flip_i != '0)) errlog_probes++;
      for (int s = 0; s < LogSources; s++) begin
        if (u_errlog.pending_q[s] && (int'(u_errlog.wait_q[s]) > errlog_longest_wait))
          errlog_longest_wait = int'(u_errlog.wait_q[s]);
      end
    end
    if (u_xor_list.rst_ni) begin
      for (int a = 0; a < 2; a++) begin
        if (u_xor_list.deliver[a]) begin
          if (u_xor_list.evt.kind == CL_XOR_EVT_LIST_ERROR) xor_list_errors++;
          else xor_records++;
        end
        if (u_xor_list.u_list.queue_valid[a] && !u_xor_list.stop[a] && u_xor_list.beyond_lane[1-a])
          xor_held_back++;
        if (u_xor_list.member_end[a] && u_xor_list.stop[a]) xor_stopped_ends++;
      end
      if (u_xor_list.pick_delivered) xor_picks++;
      if (u_xor_list.beyond_lane != '0) xor_beyond++;
    end
  end

  // Inputs change after the rising edge
  always @(posedge clk) begin
    logic [$bits(cl_dec_req_t)-1:0] request_bits;
    logic [LogSources-1:0] errlog_free;

    #1;
    cycle++;
    errlog_free = ~u_errlog.log_ready;

    // Taps of a few owners on short planes, claims and releases now and then
    soft_tap_valid = ($urandom_range(0, 3) != 0);
    soft_tap = cl_sense_tap_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    soft_tap.owner = small_owner();
    soft_tap.role = cl_role_t'($urandom_range(0, 6));
    soft_tap.beat = '0;
    soft_tap.beat[1:0] = 2'($urandom);
    soft_tap.data_valid = ($urandom_range(0, 3) != 0);
    soft_tap.last = ($urandom_range(0, 3) == 0);
    soft_claim_valid = ($urandom_range(0, 15) == 0);
    soft_claim = '{owner: small_owner(), slot: cl_soft_slot_t'($urandom)};
    soft_release_valid = ($urandom_range(0, 15) == 0);
    soft_release = cl_soft_slot_t'($urandom);
    soft_rd_req = ($urandom_range(0, 1) == 0);
    soft_rd_slot = cl_soft_slot_t'($urandom);
    soft_rd_word = 7'($urandom_range(0, 71));
    soft_rd_planes = 3'($urandom) | 3'b001;

    // The pick harnesses count up to 15 items, so they restart with a new
    // pick every 64 cycles
    queue_restart = (cycle % 64 == 0);
    queue_pick = 3'($urandom);
    rd_restart = (cycle % 64 == 32);
    rd_pick = 4'($urandom);
    wr_restart = (cycle % 64 == 16);
    wr_pick = 4'($urandom);

    // The hard queue restarts every 512 cycles with a pop rate of its own,
    // so some runs fill all 66 entries and wrap the RAM
    hard_restart = (cycle % 512 == 0);
    if (hard_restart) begin
      hard_pick = 7'($urandom);
      hard_pop_rate = $urandom_range(1, 8);
    end
    hard_push_valid = ($urandom_range(0, 1) == 0);
    hard_push_data = 4'($urandom);
    hard_push_key = 2'($urandom);
    hard_pop_ready = ($urandom_range(0, 15) < hard_pop_rate);
    hard_kill_valid = ($urandom_range(0, 31) == 0);
    hard_kill_key = 2'($urandom);

    queue_push_valid = ($urandom_range(0, 1) == 0);
    queue_push_data = 4'($urandom);
    queue_push_key = 2'($urandom);
    queue_pop_ready = ($urandom_range(0, 2) != 0);
    queue_kill_valid = ($urandom_range(0, 7) == 0);
    queue_kill_key = 2'($urandom);

    // Requests of a few owners, loads that finish, banks released by cl_post
    request_bits = {$urandom, $urandom, $urandom, $urandom};
    dispatch_req_valid = ($urandom_range(0, 3) == 0);
    dispatch_req = cl_dec_req_t'(request_bits);
    dispatch_req.ctx.owner = small_owner();
    dispatch_cfg.erased_threshold = '0;
    dispatch_evt_ready = ($urandom_range(0, 1) == 0);
    dispatch_load_ready = ($urandom_range(0, 1) == 0);
    dispatch_done_valid = ($urandom_range(0, 2) == 0);
    dispatch_done = '0;
    dispatch_done.bank = cl_bank_t'($urandom);
    dispatch_done.error = ($urandom_range(0, 15) == 0);
    dispatch_done.mem_error = ($urandom_range(0, 31) == 0);
    dispatch_start_ready = CL_ENGINES'($urandom);
    dispatch_release_valid = ($urandom_range(0, 2) == 0);
    dispatch_release = cl_bank_t'($urandom);
    dispatch_log_ready = ($urandom_range(0, 1) == 0);
    dispatch_abort = '{valid: ($urandom_range(0, 63) == 0), owner: small_owner()};
    dispatch_eng_ack = CL_ENGINES'($urandom);

    // Jobs open with one of a few tags, and aborts go through the handshake
    abort_watchdog = 24'($urandom_range(0, 3));
    abort_req_valid = ($urandom_range(0, 31) == 0);
    abort_req_tag = 16'($urandom_range(0, 3));
    abort_fetch_held = ($urandom_range(0, 1) == 0);
    abort_fetch_tag = 16'($urandom_range(0, 3));
    abort_fetch_take = ($urandom_range(0, 3) == 0);
    abort_open_valid = ($urandom_range(0, 3) == 0);
    abort_open_job = cl_job_t'($urandom_range(0, 7));
    abort_open_tag = 16'($urandom_range(0, 3));
    abort_close_valid = ($urandom_range(0, 7) == 0);
    abort_close_job = cl_job_t'($urandom_range(0, 7));
    abort_grant = ($urandom_range(0, 1) == 0);
    abort_decide = 2'($urandom);
    abort_take_owner = small_owner();
    abort_hold = ($urandom_range(0, 2) == 0);
    abort_ack = cl_abort_ack_t'($urandom) & cl_abort_ack_t'($urandom);
    abort_done_grant = ($urandom_range(0, 1) == 0);

    // Decodes of any limit, aborted now and then while they run
    ctrl_start = ($urandom_range(0, 7) == 0);
    ctrl_limit = cl_iter_t'($urandom_range(1, 3));
    ctrl_abort = ($urandom_range(0, 255) == 0);
    ctrl_pass_read = ($urandom_range(0, 3) == 0);
    ctrl_pass_column = cl_column_t'($urandom_range(0, CL_COLUMNS - 1));
    ctrl_init_write = ($urandom_range(0, 3) == 0);
    ctrl_init_column = cl_column_t'($urandom_range(0, CL_COLUMNS - 1));
    ctrl_uncorrected = ($urandom_range(0, 1023) == 0) ? cl_emem_flags_t'($urandom) : '0;
    ctrl_parity_fail = ($urandom_range(0, 1) == 0);
    ctrl_change = ($urandom_range(0, 1) == 0);

    rd_reserve = ($urandom_range(0, 2) == 0);
    rd_reserve_len = 2'($urandom);
    rd_reserve_last = ($urandom_range(0, 1) == 0);
    rd_beat_valid = ($urandom_range(0, 1) == 0);
    rd_beat_data = 4'($urandom);
    rd_beat_error = ($urandom_range(0, 7) == 0);
    rd_data_ready = ($urandom_range(0, 2) != 0);

    wr_live = (cycle > 4) && ($urandom_range(0, 31) != 0);
    wr_data_valid = ($urandom_range(0, 1) == 0);
    wr_data = 4'($urandom);
    wr_claim = ($urandom_range(0, 2) == 0);
    wr_claim_len = 2'($urandom);
    wr_read = ($urandom_range(0, 1) == 0);
    wr_fetch = ($urandom_range(0, 1) == 0);

    // Requests near a 4 KB boundary, so some of them split
    axi_awready = ($urandom_range(0, 2) != 0);
    axi_wready = ($urandom_range(0, 2) != 0);
    axi_bvalid = ($urandom_range(0, 1) == 0);
    axi_bid = 1'($urandom);
    axi_berror = ($urandom_range(0, 7) == 0);
    for (int c = 0; c < CL_WR_CLIENTS; c++) begin
      axi_req_addr[c]  = 12'($urandom_range(4032, 4095));
      axi_req_beats[c] = 2'($urandom);
    end
    axi_req_valid = CL_WR_CLIENTS'($urandom);
    axi_data_valid = CL_WR_CLIENTS'($urandom);
    axi_resp_ready = CL_WR_CLIENTS'($urandom);
    axi_hold_b = ($urandom_range(0, 7) == 0);
    axi_allow = CL_WR_CLIENTS'($urandom);
    axi_pick = 4'($urandom);

    // One search every 32 cycles, and a pair every 64. Counts of a narrow
    // range make ties common, and centers near the ends make the offsets
    // saturate.
    vref_restart = (cycle % 32 == 8);
    vref_behind_restart = (cycle % 64 == 40);
    begin
      int spread;
      spread = ($urandom_range(0, 1) == 0) ? 3 : (1 << CL_ZERO_COUNT_BITS) - 1;
      for (int i = 0; i < CL_SWEEP_SENSES_MAX; i++) begin
        vref_ones[i] = cl_count_t'($urandom_range(0, spread));
        vref_lead_ones[i] = cl_count_t'($urandom_range(0, spread));
      end
    end
    vref_lead_request = cl_valley_req_t'({$urandom, $urandom});
    vref_lead_request.page_type = cl_page_type_e'($urandom_range(0, 2));
    vref_request = cl_valley_req_t'({$urandom, $urandom});
    vref_request.page_type = cl_page_type_e'($urandom_range(0, 2));
    for (int level = 0; level < CL_LEVELS; level++) begin
      unique case ($urandom_range(
          0, 3
      ))
        0: vref_request.center[level] = cl_offset_t'(127 - $urandom_range(0, 3));
        1: vref_request.center[level] = cl_offset_t'(-128 + $urandom_range(0, 3));
        default: ;
      endcase
    end
    vref_sweep = ($urandom_range(0, 1) == 0) ? cl_valley_sweep_t'($urandom_range(0, 8)) :
        cl_valley_sweep_t'($urandom);

    // Error log: all five sources offer in the same cycle at a rate drawn
    // again at every restart, together with the read rate, so some runs fill
    // the FIFO and drop and others keep it nearly empty. Once live, the
    // copy's valid bits and entries differ only where the source was not
    // ready, so the copies stay matched, except for a rare difference
    // anywhere.
    errlog_restart = (cycle % 512 == 256);
    if (errlog_restart) begin
      errlog_read_rate  = $urandom_range(0, 16);
      errlog_burst_rate = $urandom_range(1, 8);
    end
    errlog_live = ($urandom_range(0, 3) == 0);
    errlog_offer = ($urandom_range(0, 15) < errlog_burst_rate) ? '1 :
        LogSources'($urandom & $urandom & $urandom & $urandom);
    if (!u_errlog.live_q) errlog_free = '0;
    if ($urandom_range(0, 1023) == 0) errlog_free = '1;
    errlog_valid_flip = LogSources'($urandom) & errlog_free;
    for (int s = 0; s < LogSources; s++) begin
      errlog_entry[s] = cl_log_t'($urandom);
      errlog_entry_flip[s] = errlog_free[s] ? cl_log_t'($urandom) : '0;
    end
    errlog_pick = LogSources'($urandom & $urandom);
    errlog_access_valid = ($urandom_range(0, 15) < errlog_read_rate);
    errlog_access.write = ($urandom_range(0, 7) == 0);
    errlog_access.full_word = ($urandom_range(0, 3) != 0);
    errlog_access.wdata = $urandom;
    unique case ($urandom_range(
        0, 7
    ))
      0: errlog_access.addr = CL_REG_ERRLOG_COUNT;
      1: errlog_access.addr = CL_REG_ID;
      default: errlog_access.addr = CL_REG_ERRLOG_DATA;
    endcase
    errlog_access.addr[1:0] = 2'($urandom);

    // Stripe lists: starts at random beat addresses, a quarter of them near
    // the end of a 4 KB page, and stops and frees of either accumulator. The
    // member end and event rates are drawn again at every restart, so some
    // runs keep one lane beyond its positions for long stretches.
    xor_restart = (cycle % 1024 == 512);
    if (xor_restart) begin
      xor_end_rate = $urandom_range(0, 8);
      xor_evt_rate = $urandom_range(1, 16);
      xor_pick_acc = 1'($urandom);
      xor_pick_member = 5'($urandom_range(0, 15));
    end
    xor_start = ($urandom_range(0, 3) == 0);
    xor_start_acc = 1'($urandom);
    xor_start_addr = $urandom;
    if ($urandom_range(0, 3) == 0) xor_start_addr[11:5] = 7'($urandom_range(112, 127));
    xor_start_members = ($urandom_range(0, 1) == 0) ? 5'($urandom_range(1, 31)) :
        5'($urandom_range(8, 20));
    for (int a = 0; a < 2; a++) begin
      xor_stop[a] = ($urandom_range(0, 127) == 0);
      xor_free[a] = ($urandom_range(0, 63) == 0);
      xor_member_end[a] = ($urandom_range(0, 15) < xor_end_rate);
    end
    xor_req_ready = ($urandom_range(0, 2) != 0);
    xor_beat_valid = ($urandom_range(0, 3) != 0);
    xor_beat = cl_beat_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    xor_beat_error = ($urandom_range(0, 127) == 0);
    xor_evt_ready = ($urandom_range(0, 15) < xor_evt_rate);

    if (cycle == Cycles) begin
      $display("fv_sim_block: %0d slot writes, %0d killed picks, %0d loads, %0d abort completions",
               soft_writes, queue_kills, dispatch_loads, abort_completions);
      $display(
          "fv_sim_block: %0d engine aborts, %0d read picks, %0d write picks, %0d write responses",
          ctrl_aborts, rd_picks, wr_picks, write_responses);
      $display("fv_sim_block: %0d hard queue picks popped, %0d pushes refused by a full hard queue",
               hard_picks, hard_full);
      $display("fv_sim_block: %0d marked W beats", w_marks);
      $display("fv_sim_block: %0d valley searches, %0d of them with a tie, %0d behind another",
               vref_searches, vref_ties, vref_behind_searches);
      $display(
          "fv_sim_block: %0d error log cycles with all %0d sources accepted, %0d with all held",
          errlog_all_accepted, LogSources, errlog_all_held);
      $display(
          "fv_sim_block: %0d tracked log entries read back, %0d drops, longest wait %0d cycles",
          errlog_tracked, errlog_drops, errlog_longest_wait);
      $display("fv_sim_block: %0d cycles with the copy's valid bits changed while matched",
               errlog_probes);
      $display("fv_sim_block: %0d stripe records delivered, %0d list errors, %0d picked records",
               xor_records, xor_list_errors, xor_picks);
      $display(
          "fv_sim_block: %0d cycles with a lane beyond, %0d with records held back, %0d stopped ends",
          xor_beyond, xor_held_back, xor_stopped_ends);
      $display("fv_sim_block: %0d cycles, seed %0d, 0 assertion failures", Cycles, seed);
      $finish;
    end
  end

endmodule
