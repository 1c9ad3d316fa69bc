// Layer sequencing, hazard scoreboard and early termination of one engine
//
// Phase 1 issues one edge per cycle, in edge-table order, into a pipeline
// that never stalls after the APP read. Phase 2 streams a layer out of the Q
// FIFO once its row is closed and the previous layer has been streamed, and
// the first stream of an iteration also waits for the previous iteration's
// stop decision. A column read by phase 1 stays pending in the scoreboard
// until its write back has reached the APP memory, and phase 1 stalls on a
// pending column. An abort, or a double-bit error in data the decode uses,
// stops both phases at once and lets the pipelines drain.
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
    output logic                        app_re_o,
    output cl_app_addr_t                app_raddr_o,
    output logic                        app_we_o,
    output cl_app_addr_t                app_waddr_o,
    output cl_iter_t                    app_witer_o,
    output logic           [GROUPS-1:0] q_re_o,
    output cl_q_addr_t     [GROUPS-1:0] q_raddr_o,
    output logic                        q_we_o,
    output cl_q_addr_t                  q_waddr_o,
    output cl_iter_t                    q_witer_o,
    output logic                        sign_re_o,
    output cl_sign_addr_t               sign_raddr_o,
    output logic                        sign_we_o,
    output cl_sign_addr_t               sign_waddr_o,
    output cl_iter_t                    sign_witer_o,
    output logic                        min_re_o,
    output cl_min_addr_t                min_raddr_o,
    output logic                        min_we_o,
    output cl_min_addr_t                min_waddr_o,
    output cl_iter_t                    min_witer_o,
    input  cl_emem_flags_t              uncorrected_i,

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
  localparam cl_edge_index_t LastEdge = cl_edge_index_t'(CL_EDGES - 1);
  localparam cl_layer_t LastLayer = cl_layer_t'(CL_LAYERS - 1);
  localparam cl_row_plane_t LastPlane = cl_row_plane_t'(CL_ROW_BITS - 1);

  typedef enum logic [2:0] {
    StIdle,
    StRun,
    StDrain,
    StAbort,
    StError
  } state_e;

  // Phase-1 pipeline entry
  typedef struct packed {
    logic           valid;
    cl_edge_index_t edge_index;
    cl_layer_t      layer;
    logic           first;
    logic           last;
    logic           iter0;
    logic           iter_odd;
    cl_iter_t       iter;
    cl_position_t   position;
  } p1_stage_t;

  // Memory stages
  typedef struct packed {
    logic           valid;
    cl_edge_index_t edge_index;
    logic           last;
    cl_layer_t      layer;
    logic           iter0;
    logic           iter_odd;
    cl_iter_t       iter;
  } p1_memory_t;

  // Row close and parity stages
  typedef struct packed {
    logic      valid;
    logic      last;
    cl_layer_t layer;
    logic      iter_odd;
    cl_iter_t  iter;
  } p1_close_t;

  typedef struct packed {
    logic valid;
    logic last;
    logic iter_odd;
  } p1_tail_t;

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

  function automatic cl_edge_index_t next_edge(cl_edge_index_t index);
    return (index == LastEdge) ? '0 : index + 1'b1;
  endfunction

  // Plane p of layer k is word k * CL_ROW_BITS + p of the row memory
  function automatic cl_min_addr_t row_address(cl_layer_t layer, cl_row_plane_t plane);
    return cl_min_addr_t'(layer) * cl_min_addr_t'(CL_ROW_BITS) + cl_min_addr_t'(plane);
  endfunction

  state_e                              state_q;
  state_e                              state_d;
  cl_iter_t                            limit_q;

  // Phase-1 issue state
  cl_edge_index_t                      rd_edge_q;
  cl_ldpc_edge_t                       rd_info_q;
  cl_iter_t                            rd_iter_q;
  logic               [CL_COLUMNS-1:0] pending_q;
  cl_shift_t                           rot_q               [CL_COLUMNS];
  logic               [CreditBits-1:0] credit_q;
  cl_q_addr_t                          q_tail_q;
  cl_q_addr_t                          q_head_q;
  p1_stage_t                           c1_q;
  p1_stage_t                           c2_q;
  p1_memory_t                          c3_q;
  p1_memory_t                          c4_q;
  p1_memory_t                          c5_q;
  p1_close_t                           c6_q;
  p1_tail_t                            c7_q;

  // Shift amount, registered to meet the APP read data
  logic                                shift_valid_q;
  cl_shift_t                           shift_amount_q;

  // Rows closed and waiting for phase 2
  logic               [           1:0] row_valid_q;

  // Old rows of the next layer, streamed into the staging registers
  logic                                stage_busy_q;
  logic                                stage_full_q;
  cl_layer_t                           stage_layer_q;
  cl_row_plane_t                       stage_plane_q;
  cl_iter_t                            stage_iter_q;
  logic               [           1:0] stage_read_q;
  cl_ldpc_stage_ctl_t                  stage_ctl_q;

  // Closed rows, streamed out to the row memory a plane per cycle
  logic                                store_busy_q;
  logic                                store_odd_q;
  cl_layer_t                           store_layer_q;
  cl_row_plane_t                       store_plane_q;
  cl_iter_t                            store_iter_q;
  logic               [           1:0] store_we_q;
  cl_min_addr_t       [           1:0] store_addr_q;
  cl_iter_t           [           1:0] store_witer_q;

  // Phase-2 stream state
  logic                                p2_active_q;
  cl_edge_index_t                      p2_edge_q;
  cl_ldpc_edge_t                       p2_info_q;
  cl_iter_t                            p2_iter_q;
  cl_ldpc_p2_ctl_t                     p2_ctl_q;
  cl_ldpc_p2_ctl_t                     p2_ctl_2q;
  logic               [    GROUPS-1:0] q_re_q;
  cl_q_addr_t         [    GROUPS-1:0] q_raddr_q;
  p2_stage_t                           d1_q;
  p2_stage_t                           d2_q;
  p2_stage_t                           d3_q;
  p2_stage_t                           d4_q;
  p2_stage_t                           d5_q;

  // Early termination
  logic               [           1:0] parity_fail_q;
  logic                                changed_q;
  logic                                continue_q;
  logic                                done_q;
  cl_iter_t                            iterations_q;
  logic                                converged_q;
  logic                                stall_q;

  // Memory errors. Reads of an iteration that is not yet known to run are
  // speculative, and an error found in one is held until the stop decision.
  cl_iter_t                            confirmed_q;
  mem_error_t                          held_q;
  logic                                mem_error_q;
  cl_mem_e                             mem_q;
  mem_error_t                          found;
  logic                                fire_found;
  logic                                fire_held;
  logic                                fire;

  logic                                running;
  logic                                rd_done;
  logic                                hazard;
  logic                                credit_ok;
  logic                                issue;
  logic                                start_stream;
  logic                                pop;
  logic                                gate_ok;
  logic                                stage_start;
  logic                                decide;
  logic                                pass;
  logic                                finish;
  logic                                drained;

  // Fields that travel with every stage but are not needed at the end
  wire                                 unused_stage_fields;
  assign unused_stage_fields = ^{c5_q.iter0, d5_q.iter};

  assign running = (state_q == StRun);
  assign rd_done = (rd_iter_q == limit_q);

  // Phase-1 issue
  assign hazard = pending_q[rd_info_q.column];
  assign credit_ok = (credit_q != CreditBits'(CL_Q_DEPTH));
  assign issue = running && !rd_done && credit_ok && !hazard;

  // Phase-2 stream start
  assign gate_ok = (p2_info_q.layer != '0) || (p2_iter_q == '0) || continue_q;
  assign start_stream = running && !p2_active_q && row_valid_q[p2_info_q.layer[0]] && gate_ok;
  assign pop = p2_active_q || start_stream;

  // The first edge of a layer starts the staging of the next layer's old rows,
  // which are needed from the second iteration on
  assign stage_start = c1_q.valid && c1_q.first && (!c1_q.iter0 || (c1_q.layer == LastLayer));

  // Stop decision once the last write of an iteration has landed
  assign decide = d5_q.valid && d5_q.iter_end;
  assign pass = !parity_fail_q[d5_q.iter_odd] && !changed_q && !(|change_i);
  assign finish = pass || (p2_iter_q == limit_q);

  assign drained = !(c1_q.valid || c2_q.valid || c3_q.valid || c4_q.valid || c5_q.valid ||
                     c6_q.valid || c7_q.valid || p2_ctl_q.valid || p2_ctl_2q.valid ||
                     d1_q.valid || d2_q.valid || d3_q.valid || d4_q.valid || d5_q.valid ||
                     p2_active_q);

  // Double-bit errors in the read data, two cycles after each read. Signs
  // are not read in the first iteration, and staged rows belong to the
  // iteration of the layer they are staged for.
  always_comb begin
    found = '0;
    if (d3_q.valid && uncorrected_i.q) begin
      found = '{valid: 1'b1, mem: CL_MEM_Q, iter: d3_q.iter};
    end else if (c2_q.valid && uncorrected_i.app) begin
      found = '{valid: 1'b1, mem: CL_MEM_APP, iter: c2_q.iter};
    end else if (c4_q.valid && !c4_q.iter0 && uncorrected_i.sign) begin
      found = '{valid: 1'b1, mem: CL_MEM_SIGN, iter: c4_q.iter};
    end else if (stage_read_q[1] && uncorrected_i.row) begin
      found = '{valid: 1'b1, mem: CL_MEM_ROW, iter: stage_iter_q};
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
      rd_edge_q <= '0;
      rd_info_q <= EdgeRom[0];
      rd_iter_q <= '0;
      pending_q <= '0;
      credit_q <= '0;
      q_tail_q <= '0;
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
      stall_q <= 1'b0;
      confirmed_q <= '0;
      held_q <= '0;
      mem_error_q <= 1'b0;
      mem_q <= CL_MEM_APP;
    end else begin
      state_q <= state_d;
      done_q  <= ((state_q == StDrain) || (state_q == StError)) && drained && !abort_i && !fire;
      stall_q <= running && !rd_done && credit_ok && hazard;

      if (start_i) begin
        limit_q <= iter_limit_i;
        rd_edge_q <= '0;
        rd_info_q <= EdgeRom[0];
        rd_iter_q <= '0;
        pending_q <= '0;
        credit_q <= '0;
        q_tail_q <= '0;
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
        // Issue
        if (issue) begin
          rd_edge_q <= next_edge(rd_edge_q);
          rd_info_q <= EdgeRom[next_edge(rd_edge_q)];
          if (rd_info_q.iter_end) rd_iter_q <= rd_iter_q + 1'b1;
        end

        // Scoreboard
        for (int unsigned c = 0; c < CL_COLUMNS; c++) begin
          if (issue && (rd_info_q.column == cl_column_t'(c))) begin
            pending_q[c] <= 1'b1;
          end else if (d5_q.valid && (d5_q.column == cl_column_t'(c))) begin
            pending_q[c] <= 1'b0;
          end
        end

        // Q FIFO
        credit_q <= credit_q + CreditBits'(issue) - CreditBits'(pop);
        if (c5_q.valid) q_tail_q <= q_tail_q + 1'b1;
        if (pop) q_head_q <= q_head_q + 1'b1;

        // Row buffers
        for (int unsigned b = 0; b < 2; b++) begin
          if (c6_q.valid && c6_q.last && (c6_q.layer[0] == b[0])) begin
            row_valid_q[b] <= 1'b1;
          end else if (start_stream && (p2_info_q.layer[0] == b[0])) begin
            row_valid_q[b] <= 1'b0;
          end
        end

        // Phase-2 stream
        if (pop) begin
          p2_active_q <= !p2_info_q.last;
          p2_edge_q   <= next_edge(p2_edge_q);
          p2_info_q   <= EdgeRom[next_edge(p2_edge_q)];
          if (p2_info_q.iter_end) p2_iter_q <= p2_iter_q + 1'b1;
        end
        if (abort_i || fire) p2_active_q <= 1'b0;

        // Early termination
        if (c7_q.valid && c7_q.last && (|parity_fail_i)) begin
          parity_fail_q[c7_q.iter_odd] <= 1'b1;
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

  // Compressed-row streams
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_busy_q <= 1'b0;
      stage_full_q <= 1'b0;
      stage_layer_q <= '0;
      stage_plane_q <= '0;
      stage_iter_q <= '0;
      stage_read_q <= '0;
      stage_ctl_q <= '0;
      store_busy_q <= 1'b0;
      store_odd_q <= 1'b0;
      store_layer_q <= '0;
      store_plane_q <= '0;
      store_we_q <= '0;
      store_addr_q <= '0;
      store_iter_q <= '0;
      store_witer_q <= '0;
    end else if (start_i) begin
      stage_busy_q <= 1'b0;
      stage_full_q <= 1'b0;
      stage_read_q <= '0;
      stage_ctl_q  <= '0;
      store_busy_q <= 1'b0;
      store_we_q   <= '0;
    end else begin
      // Staged planes reach the lanes with the read data
      stage_read_q <= {stage_read_q[0], stage_busy_q};
      stage_ctl_q  <= '{valid: stage_busy_q, plane: stage_plane_q};

      // Staging reads
      if (stage_start) begin
        stage_busy_q  <= 1'b1;
        stage_full_q  <= 1'b0;
        stage_layer_q <= (c1_q.layer == LastLayer) ? '0 : c1_q.layer + 1'b1;
        stage_plane_q <= '0;
        stage_iter_q  <= (c1_q.layer == LastLayer) ? c1_q.iter + 1'b1 : c1_q.iter;
      end else if (stage_busy_q) begin
        stage_plane_q <= stage_plane_q + 1'b1;
        if (stage_plane_q == LastPlane) begin
          stage_busy_q <= 1'b0;
          stage_full_q <= 1'b1;
        end
      end

      // Row stores, written two cycles after the lanes see the plane
      if (c6_q.valid && c6_q.last) begin
        store_busy_q  <= 1'b1;
        store_odd_q   <= c6_q.layer[0];
        store_layer_q <= c6_q.layer;
        store_plane_q <= '0;
        store_iter_q  <= c6_q.iter;
      end else if (store_busy_q) begin
        store_plane_q <= store_plane_q + 1'b1;
        if (store_plane_q == LastPlane) store_busy_q <= 1'b0;
      end
      store_we_q[0] <= store_busy_q;
      store_addr_q[0] <= row_address(store_layer_q, store_plane_q);
      store_we_q[1] <= store_we_q[0];
      store_addr_q[1] <= store_addr_q[0];
      store_witer_q[0] <= store_iter_q;
      store_witer_q[1] <= store_witer_q[0];
    end
  end

  // Rotation of each column in the APP memory
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < CL_COLUMNS; c++) rot_q[c] <= '0;
    end else begin
      for (int unsigned c = 0; c < CL_COLUMNS; c++) begin
        if (init_write_i && (init_write_column_i == cl_column_t'(c))) begin
          rot_q[c] <= '0;
        end else if (d5_q.valid && (d5_q.column == cl_column_t'(c))) begin
          rot_q[c] <= d5_q.shift;
        end
      end
    end
  end

  // Pipelines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_q <= '0;
      c2_q <= '0;
      c3_q <= '0;
      c4_q <= '0;
      c5_q <= '0;
      c6_q <= '0;
      c7_q <= '0;
      shift_valid_q <= 1'b0;
      shift_amount_q <= '0;
      p2_ctl_q <= '0;
      p2_ctl_2q <= '0;
      q_re_q <= '0;
      q_raddr_q <= '0;
      d1_q <= '0;
      d2_q <= '0;
      d3_q <= '0;
      d4_q <= '0;
      d5_q <= '0;
    end else begin
      c1_q <= '{
          valid: issue,
          edge_index: rd_edge_q,
          layer: rd_info_q.layer,
          first: rd_info_q.first,
          last: rd_info_q.last,
          iter0: (rd_iter_q == '0),
          iter_odd: rd_iter_q[0],
          iter: rd_iter_q,
          position: rd_info_q.position
      };
      c2_q <= c1_q;
      c3_q <= '{
          valid: c2_q.valid,
          edge_index: c2_q.edge_index,
          last: c2_q.last,
          layer: c2_q.layer,
          iter0: c2_q.iter0,
          iter_odd: c2_q.iter_odd,
          iter: c2_q.iter
      };
      c4_q <= c3_q;
      c5_q <= c4_q;
      c6_q <= '{
          valid: c5_q.valid,
          last: c5_q.last,
          layer: c5_q.layer,
          iter_odd: c5_q.iter_odd,
          iter: c5_q.iter
      };
      c7_q <= '{valid: c6_q.valid, last: c6_q.last, iter_odd: c6_q.iter_odd};
      shift_valid_q <= issue || pass_read_i;
      shift_amount_q <= issue ? (rd_info_q.shift - rot_q[rd_info_q.column])
                              : (cl_shift_t'(0) - rot_q[pass_read_column_i]);
      p2_ctl_q <= '{valid: pop, odd: p2_info_q.layer[0], position: p2_info_q.position};
      p2_ctl_2q <= p2_ctl_q;
      q_re_q <= {GROUPS{pop}};
      q_raddr_q <= {GROUPS{q_head_q}};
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
  assign app_re_o = issue || pass_read_i;
  assign app_raddr_o = issue ? rd_info_q.column : pass_read_column_i;
  assign app_we_o = d4_q.valid || init_write_i;
  assign app_waddr_o = init_write_i ? init_write_column_i : d4_q.column;
  assign app_witer_o = d4_q.iter;
  assign q_re_o = q_re_q;
  assign q_raddr_o = q_raddr_q;
  assign q_we_o = c5_q.valid;
  assign q_waddr_o = q_tail_q;
  assign q_witer_o = c5_q.iter;
  assign sign_re_o = c2_q.valid && !c2_q.iter0;
  assign sign_raddr_o = c2_q.edge_index;
  assign sign_we_o = c5_q.valid;
  assign sign_waddr_o = c5_q.edge_index;
  assign sign_witer_o = c5_q.iter;
  assign min_re_o = stage_busy_q;
  assign min_raddr_o = row_address(stage_layer_q, stage_plane_q);
  assign min_we_o = store_we_q[1];
  assign min_waddr_o = store_addr_q[1];
  assign min_witer_o = store_witer_q[1];

  // Rotation by the edge shift minus the stored rotation
  assign shift_valid_o = shift_valid_q;
  assign shift_amount_o = shift_amount_q;

  assign p1_ctl_o = '{
          valid: c2_q.valid,
          first: c2_q.first,
          last: c2_q.last,
          iter0: c2_q.iter0,
          odd: c2_q.layer[0],
          position: c2_q.position
      };
  assign p2_ctl_o = p2_ctl_2q;
  assign stage_ctl_o = stage_ctl_q;
  assign store_ctl_o = '{valid: store_busy_q, odd: store_odd_q, plane: store_plane_q};

  assign idle_o = (state_q == StIdle);
  assign done_o = done_q;
  assign iterations_o = iterations_q;
  assign converged_o = converged_q;
  assign mem_error_o = mem_error_q;
  assign mem_o = mem_q;
  assign stall_o = stall_q;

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
  `CL_ASSERT(cl_ldpc_ctrl_one_app_read, !(issue && pass_read_i))
  `CL_ASSERT(cl_ldpc_ctrl_one_app_write, !(init_write_i && d4_q.valid))
  `CL_ASSERT(cl_ldpc_ctrl_pass_idle, (pass_read_i || init_write_i) |-> (state_q == StIdle))
  `CL_ASSERT(cl_ldpc_ctrl_stream_exclusive, start_stream |-> !p2_active_q)
  `CL_ASSERT(cl_ldpc_ctrl_stream_layer_start, start_stream |-> p2_info_q.first)
  `CL_ASSERT(cl_ldpc_ctrl_row_single, (c6_q.valid && c6_q.last) |-> !row_valid_q[c6_q.layer[0]])
  // A layer's old rows are staged before its first edge, and a store ends
  // before the next row closes
  `CL_ASSERT(
      cl_ldpc_ctrl_stage_ready,
      (c1_q.valid && c1_q.first && !c1_q.iter0) |-> (stage_full_q && (stage_layer_q == c1_q.layer)))
  `CL_ASSERT(cl_ldpc_ctrl_stage_single, stage_start |-> !stage_busy_q)
  `CL_ASSERT(cl_ldpc_ctrl_store_single, (c6_q.valid && c6_q.last) |-> !store_busy_q)
  `CL_ASSERT(cl_ldpc_ctrl_row_rw_apart,
             (stage_busy_q && (store_busy_q || (|store_we_q))) |-> (stage_layer_q != store_layer_q))
  `CL_ASSERT(cl_ldpc_ctrl_credit_range, credit_q <= CreditBits'(CL_Q_DEPTH))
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
      if (q_we_o) shadow_edge_q[q_waddr_o] <= c5_q.edge_index;
      for (int unsigned c = 0; c < CL_COLUMNS; c++) begin
        shadow_pending_q[c] <= shadow_pending_q[c]
                               + ((issue && (rd_info_q.column == cl_column_t'(c))) ? 1 : 0)
                               - ((d5_q.valid && (d5_q.column == cl_column_t'(c))) ? 1 : 0);
      end
    end
  end

  `CL_ASSERT(cl_ldpc_ctrl_qfifo_overflow,
             q_we_o |-> ((shadow_count_q != CreditBits'(CL_Q_DEPTH)) || pop))
  `CL_ASSERT(cl_ldpc_ctrl_qfifo_underflow, pop |-> (shadow_count_q != '0))
  `CL_ASSERT(cl_ldpc_ctrl_qfifo_order, pop |-> (shadow_edge_q[q_head_q] == p2_edge_q))
  `CL_ASSERT(cl_ldpc_ctrl_no_pending_read, issue |-> (shadow_pending_q[rd_info_q.column] == 0))
  // The first write of an iteration waits for the previous iteration's decision
  `CL_ASSERT(cl_ldpc_ctrl_write_after_decision,
             d4_q.valid |-> (shadow_writes_q < (shadow_continues_q + 1) * CL_EDGES))
  `CL_ASSERT(cl_ldpc_ctrl_write_pending,
             (d4_q.valid && running) |-> (shadow_pending_q[d4_q.column] == 1))
`endif

endmodule
