// Decode control of one engine: phase-2 streams and early termination
//
// Phase 1 (cl_ldpc_issue) issues one edge per cycle into a pipeline that
// never stalls after the APP read, and cl_ldpc_rows moves the compressed
// rows. Phase 2 streams a layer out of the Q FIFO once its row is closed and
// the previous layer has been streamed, and the first stream of an iteration
// also waits for the previous iteration's stop decision. An abort, or a
// double-bit error in data the decode uses, stops both phases at once and
// lets the pipelines drain.
`include "cl_assert.svh"

module cl_ldpc_ctrl
  import cl_code_pkg::*;
  import cl_pkg::*;
  import cl_ldpc_pkg::*;
#(
    parameter int unsigned GROUPS = CL_LANE_GROUPS
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode command and result
    input  logic     start_i,
    input  cl_iter_t iter_limit_i,
    input  logic     abort_i,
    output logic     idle_o,
    output logic     done_o,
    output cl_iter_t iterations_o,
    output logic     converged_o,
    output logic     mem_error_o,
    output cl_mem_e  mem_o,

    // Output pass reads and initialization writes
    input logic       pass_read_i,
    input cl_column_t pass_read_column_i,
    input logic       init_write_i,
    input cl_column_t init_write_column_i,

    // Memory control
    output logic           app_read_o,
    output cl_app_addr_t   app_read_column_o,
    output logic           app_we_o,
    output cl_app_addr_t   app_waddr_o,
    output cl_iter_t       app_witer_o,
    output logic           q_pop_o,
    output cl_q_addr_t     q_head_o,
    output logic           q_we_o,
    output cl_q_addr_t     q_waddr_o,
    output cl_iter_t       q_witer_o,
    output logic           sign_re_o,
    output cl_sign_addr_t  sign_raddr_o,
    output logic           sign_we_o,
    output cl_sign_addr_t  sign_waddr_o,
    output cl_iter_t       sign_witer_o,
    output logic           min_re_o,
    output cl_min_addr_t   min_raddr_o,
    output logic           min_we_o,
    output cl_min_addr_t   min_waddr_o,
    output cl_iter_t       min_witer_o,
    input  cl_emem_flags_t uncorrected_i,

    // Shifter and lanes
    output logic                            shift_valid_o,
    output cl_shift_t                       shift_amount_o,
    output cl_ldpc_p1_ctl_t                 p1_ctl_o,
    output cl_ldpc_p2_ctl_t                 p2_ctl_o,
    output cl_ldpc_stage_ctl_t              stage_ctl_o,
    output cl_ldpc_store_ctl_t              store_ctl_o,
    input  logic               [GROUPS-1:0] parity_fail_i,
    input  logic               [GROUPS-1:0] change_i,

    output logic stall_o
);

  localparam cl_ldpc_edge_rom_t EdgeRom = cl_ldpc_edge_rom();
  localparam int unsigned CreditBits = $clog2(CL_Q_DEPTH + 1);

  typedef enum logic [2:0] {
    StIdle,
    StRun,
    StDrain,
    StAbort,
    StError
  } state_e;

  // Phase-2 pipeline entry
  typedef struct packed {
    logic       valid;
    cl_column_t column;
    cl_shift_t  shift;
    logic       iter_end;
    logic       iter_odd;
    cl_iter_t   iter;
  } p2_stage_t;

  // A double-bit error found in a read, with the iteration the read belongs to
  typedef struct packed {
    logic     valid;
    cl_mem_e  mem;
    cl_iter_t iter;
  } mem_error_t;

  state_e                state_q;
  state_e                state_d;
  cl_iter_t              limit_q;

  // Phase 1
  logic                  issue;
  logic                  p1_busy;
  logic                  open;
  cl_layer_t             open_layer;
  cl_iter_t              open_iter;
  logic                  open_iter0;
  logic                  close;
  cl_layer_t             close_layer;
  cl_iter_t              close_iter;
  logic                  parity;
  logic                  parity_odd;
  logic                  app_check;
  cl_iter_t              app_check_iter;
  logic                  sign_check;
  cl_iter_t              sign_check_iter;
  logic                  stage_check;
  cl_iter_t              stage_iter;

  // Rows closed and waiting for phase 2
  logic            [1:0] row_valid_q;

  // Phase-2 stream state
  cl_q_addr_t            q_head_q;
  logic                  p2_active_q;
  cl_edge_index_t        p2_edge_q;
  cl_ldpc_edge_t         p2_info_q;
  cl_iter_t              p2_iter_q;
  cl_ldpc_p2_ctl_t       p2_ctl_q;
  cl_ldpc_p2_ctl_t       p2_ctl_2q;
  p2_stage_t             d1_q;
  p2_stage_t             d2_q;
  p2_stage_t             d3_q;
  p2_stage_t             d4_q;
  p2_stage_t             d5_q;

  // Early termination
  logic            [1:0] parity_fail_q;
  logic                  changed_q;
  logic                  continue_q;
  logic                  done_q;
  cl_iter_t              iterations_q;
  logic                  converged_q;

  // Memory errors. Reads of an iteration that is not yet known to run are
  // speculative, and an error found in one is held until the stop decision.
  cl_iter_t              confirmed_q;
  mem_error_t            held_q;
  logic                  mem_error_q;
  cl_mem_e               mem_q;
  mem_error_t            found;
  logic                  fire_found;
  logic                  fire_held;
  logic                  fire;

  logic                  running;
  logic                  start_stream;
  logic                  pop;
  logic                  gate_ok;
  logic                  decide;
  logic                  pass;
  logic                  finish;
  logic                  drained;

  // Fields that travel with every stage but are not needed at the end
  wire                   unused_stage_fields;
  assign unused_stage_fields = ^d5_q.iter;

  assign running = (state_q == StRun);

  cl_ldpc_issue u_issue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .run_i              (running),
      .limit_i            (limit_q),
      .pop_i              (pop),
      .write_valid_i      (d5_q.valid),
      .write_column_i     (d5_q.column),
      .write_shift_i      (d5_q.shift),
      .pass_read_i        (pass_read_i),
      .pass_read_column_i (pass_read_column_i),
      .init_write_i       (init_write_i),
      .init_write_column_i(init_write_column_i),
      .issue_o            (issue),
      .app_read_o         (app_read_o),
      .app_read_column_o  (app_read_column_o),
      .q_we_o             (q_we_o),
      .q_waddr_o          (q_waddr_o),
      .q_witer_o          (q_witer_o),
      .sign_re_o          (sign_re_o),
      .sign_raddr_o       (sign_raddr_o),
      .sign_we_o          (sign_we_o),
      .sign_waddr_o       (sign_waddr_o),
      .sign_witer_o       (sign_witer_o),
      .shift_valid_o      (shift_valid_o),
      .shift_amount_o     (shift_amount_o),
      .p1_ctl_o           (p1_ctl_o),
      .open_o             (open),
      .open_layer_o       (open_layer),
      .open_iter_o        (open_iter),
      .open_iter0_o       (open_iter0),
      .close_o            (close),
      .close_layer_o      (close_layer),
      .close_iter_o       (close_iter),
      .parity_o           (parity),
      .parity_odd_o       (parity_odd),
      .app_check_o        (app_check),
      .app_check_iter_o   (app_check_iter),
      .sign_check_o       (sign_check),
      .sign_check_iter_o  (sign_check_iter),
      .busy_o             (p1_busy),
      .stall_o            (stall_o)
  );

  cl_ldpc_rows u_rows (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .open_i       (open),
      .open_layer_i (open_layer),
      .open_iter_i  (open_iter),
      .open_iter0_i (open_iter0),
      .close_i      (close),
      .close_layer_i(close_layer),
      .close_iter_i (close_iter),
      .min_re_o     (min_re_o),
      .min_raddr_o  (min_raddr_o),
      .min_we_o     (min_we_o),
      .min_waddr_o  (min_waddr_o),
      .min_witer_o  (min_witer_o),
      .stage_ctl_o  (stage_ctl_o),
      .store_ctl_o  (store_ctl_o),
      .stage_check_o(stage_check),
      .stage_iter_o (stage_iter)
  );

  // Phase-2 stream start
  assign gate_ok = (p2_info_q.layer != '0) || (p2_iter_q == '0) || continue_q;
  assign start_stream = running && !p2_active_q && row_valid_q[p2_info_q.layer[0]] && gate_ok;
  assign pop = p2_active_q || start_stream;

  // Stop decision once the last write of an iteration has landed
  assign decide = d5_q.valid && d5_q.iter_end;
  assign pass = !parity_fail_q[d5_q.iter_odd] && !changed_q && !(|change_i);
  assign finish = pass || (p2_iter_q == limit_q);

  assign drained = !(p1_busy || p2_ctl_q.valid || p2_ctl_2q.valid || d1_q.valid || d2_q.valid ||
                     d3_q.valid || d4_q.valid || d5_q.valid || p2_active_q);

  // Double-bit errors in the read data, two cycles after each read. Signs
  // are not read in the first iteration, and staged rows belong to the
  // iteration of the layer they are staged for.
  always_comb begin
    found = '0;
    if (d3_q.valid && uncorrected_i.q) begin
      found = '{valid: 1'b1, mem: CL_MEM_Q, iter: d3_q.iter};
    end else if (app_check && uncorrected_i.app) begin
      found = '{valid: 1'b1, mem: CL_MEM_APP, iter: app_check_iter};
    end else if (sign_check && uncorrected_i.sign) begin
      found = '{valid: 1'b1, mem: CL_MEM_SIGN, iter: sign_check_iter};
    end else if (stage_check && uncorrected_i.row) begin
      found = '{valid: 1'b1, mem: CL_MEM_ROW, iter: stage_iter};
    end
  end

  assign fire_found = found.valid && (found.iter <= confirmed_q);
  assign fire_held = held_q.valid && (held_q.iter <= confirmed_q);
  assign fire = ((state_q == StRun) || (state_q == StDrain)) && !abort_i &&
                (fire_found || fire_held);

  always_comb begin
    state_d = state_q;
    case (state_q)
      StIdle:  if (start_i) state_d = StRun;
      StRun: begin
        if (abort_i) state_d = StAbort;
        else if (fire) state_d = StError;
        else if (decide && finish) state_d = StDrain;
      end
      StDrain: begin
        if (abort_i) state_d = StAbort;
        else if (fire) state_d = StError;
        else if (drained) state_d = StIdle;
      end
      StError: begin
        if (abort_i) state_d = StAbort;
        else if (drained) state_d = StIdle;
      end
      StAbort: if (drained) state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  // Decode state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      limit_q <= cl_iter_t'(1);
      q_head_q <= '0;
      row_valid_q <= '0;
      p2_active_q <= 1'b0;
      p2_edge_q <= '0;
      p2_info_q <= EdgeRom[0];
      p2_iter_q <= '0;
      parity_fail_q <= '0;
      changed_q <= 1'b0;
      continue_q <= 1'b0;
      done_q <= 1'b0;
      iterations_q <= '0;
      converged_q <= 1'b0;
      confirmed_q <= '0;
      held_q <= '0;
      mem_error_q <= 1'b0;
      mem_q <= CL_MEM_APP;
    end else begin
      state_q <= state_d;
      done_q  <= ((state_q == StDrain) || (state_q == StError)) && drained && !abort_i && !fire;

      if (start_i) begin
        limit_q <= iter_limit_i;
        q_head_q <= '0;
        row_valid_q <= '0;
        p2_active_q <= 1'b0;
        p2_edge_q <= '0;
        p2_info_q <= EdgeRom[0];
        p2_iter_q <= '0;
        parity_fail_q <= '0;
        changed_q <= 1'b0;
        continue_q <= 1'b0;
        confirmed_q <= '0;
        held_q <= '0;
        mem_error_q <= 1'b0;
      end else begin
        // Row buffers
        for (int unsigned b = 0; b < 2; b++) begin
          if (close && (close_layer[0] == b[0])) begin
            row_valid_q[b] <= 1'b1;
          end else if (start_stream && (p2_info_q.layer[0] == b[0])) begin
            row_valid_q[b] <= 1'b0;
          end
        end

        // Phase-2 stream
        if (pop) begin
          q_head_q    <= q_head_q + 1'b1;
          p2_active_q <= !p2_info_q.last;
          p2_edge_q   <= cl_ldpc_next_edge(p2_edge_q);
          p2_info_q   <= EdgeRom[cl_ldpc_next_edge(p2_edge_q)];
          if (p2_info_q.iter_end) p2_iter_q <= p2_iter_q + 1'b1;
        end
        if (abort_i || fire) p2_active_q <= 1'b0;

        // Early termination
        if (parity && (|parity_fail_i)) begin
          parity_fail_q[parity_odd] <= 1'b1;
        end
        if (start_stream && (p2_info_q.layer == '0)) continue_q <= 1'b0;
        if (decide) begin
          if (finish) begin
            iterations_q <= p2_iter_q;
            converged_q  <= pass;
          end else begin
            continue_q <= 1'b1;
            confirmed_q <= p2_iter_q;
            parity_fail_q[d5_q.iter_odd] <= 1'b0;
          end
          changed_q <= 1'b0;
        end else if (d5_q.valid && (|change_i)) begin
          changed_q <= 1'b1;
        end

        // Memory errors: the first one that counts stops the decode, and a
        // held one is dropped when the decode stops before its iteration
        if (fire) begin
          mem_error_q  <= 1'b1;
          mem_q        <= fire_held ? held_q.mem : found.mem;
          iterations_q <= (fire_held ? held_q.iter : found.iter) + 1'b1;
          converged_q  <= 1'b0;
        end
        if (decide && finish) begin
          held_q <= '0;
        end else if (found.valid && !fire_found && !held_q.valid) begin
          held_q <= found;
        end
      end
    end
  end

  // Phase-2 pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_ctl_q <= '0;
      p2_ctl_2q <= '0;
      d1_q <= '0;
      d2_q <= '0;
      d3_q <= '0;
      d4_q <= '0;
      d5_q <= '0;
    end else begin
      p2_ctl_q <= '{valid: pop, odd: p2_info_q.layer[0], position: p2_info_q.position};
      p2_ctl_2q <= p2_ctl_q;
      d1_q <= '{
          valid: pop,
          column: p2_info_q.column,
          shift: p2_info_q.shift,
          iter_end: p2_info_q.iter_end,
          iter_odd: p2_iter_q[0],
          iter: p2_iter_q
      };
      d2_q <= d1_q;
      d3_q <= d2_q;
      d4_q <= d3_q;
      d5_q <= d4_q;
    end
  end

  // Memory ports
  assign app_we_o = d4_q.valid || init_write_i;
  assign app_waddr_o = init_write_i ? init_write_column_i : d4_q.column;
  assign app_witer_o = d4_q.iter;
  assign q_pop_o = pop;
  assign q_head_o = q_head_q;

  assign p2_ctl_o = p2_ctl_2q;

  assign idle_o = (state_q == StIdle);
  assign done_o = done_q;
  assign iterations_o = iterations_q;
  assign converged_o = converged_q;
  assign mem_error_o = mem_error_q;
  assign mem_o = mem_q;

  // Assertions
  `CL_ASSERT_KNOWN(cl_ldpc_ctrl_command_known, {start_i, pass_read_i, init_write_i})
  `CL_ASSERT(cl_ldpc_ctrl_start_idle, start_i |-> (state_q == StIdle))
  `CL_ASSERT(cl_ldpc_ctrl_abort_busy,
             abort_i |-> ((state_q == StRun) || (state_q == StDrain) || (state_q == StError)))
  `CL_ASSERT(cl_ldpc_ctrl_abort_quiet,
             ((state_q == StAbort) || (state_q == StError)) |-> !(issue || start_stream))
  // Reads run at most one iteration ahead of the last decision
  `CL_ASSERT(cl_ldpc_ctrl_held_next, held_q.valid |-> (held_q.iter <= confirmed_q + 1'b1))
  `CL_ASSERT(cl_ldpc_ctrl_error_done, (done_q && mem_error_q) |-> !converged_q)
  `CL_ASSERT(
      cl_ldpc_ctrl_limit_range,
      start_i |-> ((iter_limit_i >= cl_iter_t'(1)) && (iter_limit_i <= cl_iter_t'(CL_ITER_MAX))))
  `CL_ASSERT(cl_ldpc_ctrl_one_app_write, !(init_write_i && d4_q.valid))
  `CL_ASSERT(cl_ldpc_ctrl_pass_idle, (pass_read_i || init_write_i) |-> (state_q == StIdle))
  `CL_ASSERT(cl_ldpc_ctrl_stream_exclusive, start_stream |-> !p2_active_q)
  `CL_ASSERT(cl_ldpc_ctrl_stream_layer_start, start_stream |-> p2_info_q.first)
  `CL_ASSERT(cl_ldpc_ctrl_row_single, close |-> !row_valid_q[close_layer[0]])
  `CL_ASSERT(cl_ldpc_ctrl_decide_quiet, decide |-> !p2_active_q)

`ifndef SYNTHESIS
  // Shadow counters for the FIFO and hazard checks
  logic           [CreditBits-1:0] shadow_count_q;
  cl_edge_index_t                  shadow_edge_q      [CL_Q_DEPTH];
  int unsigned                     shadow_pending_q   [CL_COLUMNS];
  int unsigned                     shadow_writes_q;
  int unsigned                     shadow_continues_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_count_q <= '0;
      shadow_writes_q <= 0;
      shadow_continues_q <= 0;
      for (int unsigned c = 0; c < CL_COLUMNS; c++) shadow_pending_q[c] <= 0;
    end else if (start_i) begin
      shadow_count_q <= '0;
      shadow_writes_q <= 0;
      shadow_continues_q <= 0;
      for (int unsigned c = 0; c < CL_COLUMNS; c++) shadow_pending_q[c] <= 0;
    end else begin
      if (d4_q.valid) shadow_writes_q <= shadow_writes_q + 1;
      if (decide && !finish) shadow_continues_q <= shadow_continues_q + 1;
      shadow_count_q <= shadow_count_q + CreditBits'(q_we_o) - CreditBits'(pop);
      if (q_we_o) shadow_edge_q[q_waddr_o] <= sign_waddr_o;
      for (int unsigned c = 0; c < CL_COLUMNS; c++) begin
        shadow_pending_q[c] <= shadow_pending_q[c]
                               + ((issue && (app_read_column_o == cl_column_t'(c))) ? 1 : 0)
                               - ((d5_q.valid && (d5_q.column == cl_column_t'(c))) ? 1 : 0);
      end
    end
  end

  `CL_ASSERT(cl_ldpc_ctrl_qfifo_overflow,
             q_we_o |-> ((shadow_count_q != CreditBits'(CL_Q_DEPTH)) || pop))
  `CL_ASSERT(cl_ldpc_ctrl_qfifo_underflow, pop |-> (shadow_count_q != '0))
  `CL_ASSERT(cl_ldpc_ctrl_qfifo_order, pop |-> (shadow_edge_q[q_head_q] == p2_edge_q))
  `CL_ASSERT(cl_ldpc_ctrl_no_pending_read, issue |-> (shadow_pending_q[app_read_column_o] == 0))
  // The first write of an iteration waits for the previous iteration's decision
  `CL_ASSERT(cl_ldpc_ctrl_write_after_decision,
             d4_q.valid |-> (shadow_writes_q < (shadow_continues_q + 1) * CL_EDGES))
  `CL_ASSERT(cl_ldpc_ctrl_write_pending,
             (d4_q.valid && running) |-> (shadow_pending_q[d4_q.column] == 1))
`endif

endmodule
