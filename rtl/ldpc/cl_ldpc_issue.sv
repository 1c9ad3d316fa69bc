// Phase-1 issue of one engine
//
// Edges are issued one per cycle in edge-table order into a pipeline that
// never stalls after the APP read. A column read here stays pending in the
// scoreboard until its write back has landed in the APP memory, and an edge
// on a pending column waits, as does every edge while the Q FIFO is full.
// The rotation table tracks the rotation each column was last written in.
// The read request leaves here one cycle before the APP read, because every
// lane group registers its own copy next to its RAMs.
`include "cl_assert.svh"

module cl_ldpc_issue
  import cl_code_pkg::*;
  import cl_pkg::*;
  import cl_ldpc_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     start_i,
    input logic     run_i,
    input cl_iter_t limit_i,

    // Q FIFO pop and APP write back from phase 2
    input logic       pop_i,
    input logic       write_valid_i,
    input cl_column_t write_column_i,
    input cl_shift_t  write_shift_i,

    // Output pass reads and initialization writes
    input logic       pass_read_i,
    input cl_column_t pass_read_column_i,
    input logic       init_write_i,
    input cl_column_t init_write_column_i,

    // APP read request, registered in each lane group before the RAM
    output logic         issue_o,
    output logic         app_read_o,
    output cl_app_addr_t app_read_column_o,

    // Memory control
    output logic          q_we_o,
    output cl_q_addr_t    q_waddr_o,
    output cl_iter_t      q_witer_o,
    output logic          sign_re_o,
    output cl_sign_addr_t sign_raddr_o,
    output logic          sign_we_o,
    output cl_sign_addr_t sign_waddr_o,
    output cl_iter_t      sign_witer_o,

    // Shifter and lanes
    output logic            shift_valid_o,
    output cl_shift_t       shift_amount_o,
    output cl_ldpc_p1_ctl_t p1_ctl_o,

    // First edge of a layer, one cycle after its APP read
    output logic      open_o,
    output cl_layer_t open_layer_o,
    output cl_iter_t  open_iter_o,
    output logic      open_iter0_o,

    // Row closed, and its parity result one cycle later
    output logic      close_o,
    output cl_layer_t close_layer_o,
    output cl_iter_t  close_iter_o,
    output logic      parity_o,
    output logic      parity_odd_o,

    // Reads in their SECDED check, for the error flags
    output logic     app_check_o,
    output cl_iter_t app_check_iter_o,
    output logic     sign_check_o,
    output cl_iter_t sign_check_iter_o,

    output logic busy_o,
    output logic stall_o
);

  localparam cl_ldpc_edge_rom_t EdgeRom = cl_ldpc_edge_rom();
  localparam int unsigned CreditBits = $clog2(CL_Q_DEPTH + 1);

  // Pipeline entry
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

  cl_edge_index_t                  rd_edge_q;
  cl_ldpc_edge_t                   rd_info_q;
  cl_iter_t                        rd_iter_q;
  logic           [CL_COLUMNS-1:0] pending_q;
  cl_shift_t                       rot_q               [CL_COLUMNS];
  logic           [CreditBits-1:0] credit_q;
  cl_q_addr_t                      q_tail_q;
  p1_stage_t                       c0_q;
  p1_stage_t                       c1_q;
  p1_stage_t                       c2_q;
  p1_memory_t                      c3_q;
  p1_memory_t                      c4_q;
  p1_memory_t                      c5_q;
  p1_close_t                       c6_q;
  p1_tail_t                        c7_q;
  logic                            shift_valid_q;
  cl_shift_t                       shift_amount_q;
  logic                            shift_valid_2q;
  cl_shift_t                       shift_amount_2q;
  logic                            sign_re_q;
  cl_sign_addr_t                   sign_raddr_q;
  logic                            stall_q;

  logic                            rd_done;
  logic                            hazard;
  logic                            credit_ok;
  logic                            issue;

  // Fields that travel with every stage but are not needed at the end
  wire                             unused_stage_fields;
  assign unused_stage_fields = c5_q.iter0;

  assign rd_done = (rd_iter_q == limit_i);
  assign hazard = pending_q[rd_info_q.column];
  assign credit_ok = (credit_q != CreditBits'(CL_Q_DEPTH));
  assign issue = run_i && !rd_done && credit_ok && !hazard;

  // Issue state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_edge_q <= '0;
      rd_info_q <= EdgeRom[0];
      rd_iter_q <= '0;
      pending_q <= '0;
      credit_q  <= '0;
      q_tail_q  <= '0;
      stall_q   <= 1'b0;
    end else begin
      stall_q <= run_i && !rd_done && credit_ok && hazard;

      if (start_i) begin
        rd_edge_q <= '0;
        rd_info_q <= EdgeRom[0];
        rd_iter_q <= '0;
        pending_q <= '0;
        credit_q  <= '0;
        q_tail_q  <= '0;
      end else begin
        if (issue) begin
          rd_edge_q <= cl_ldpc_next_edge(rd_edge_q);
          rd_info_q <= EdgeRom[cl_ldpc_next_edge(rd_edge_q)];
          if (rd_info_q.iter_end) rd_iter_q <= rd_iter_q + 1'b1;
        end

        // Scoreboard
        for (int unsigned c = 0; c < CL_COLUMNS; c++) begin
          if (issue && (rd_info_q.column == cl_column_t'(c))) begin
            pending_q[c] <= 1'b1;
          end else if (write_valid_i && (write_column_i == cl_column_t'(c))) begin
            pending_q[c] <= 1'b0;
          end
        end

        // Q FIFO
        credit_q <= credit_q + CreditBits'(issue) - CreditBits'(pop_i);
        if (c5_q.valid) q_tail_q <= q_tail_q + 1'b1;
      end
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
        end else if (write_valid_i && (write_column_i == cl_column_t'(c))) begin
          rot_q[c] <= write_shift_i;
        end
      end
    end
  end

  // Pipeline. Each lane group registers the APP read request for its own
  // RAMs, so the read is made one cycle after the issue (stage 0) and the
  // shift amount is delayed to match.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c0_q <= '0;
      c1_q <= '0;
      c2_q <= '0;
      c3_q <= '0;
      c4_q <= '0;
      c5_q <= '0;
      c6_q <= '0;
      c7_q <= '0;
      shift_valid_q <= 1'b0;
      shift_amount_q <= '0;
      shift_valid_2q <= 1'b0;
      shift_amount_2q <= '0;
      sign_re_q <= 1'b0;
    end else begin
      c0_q <= '{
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
      c1_q <= c0_q;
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
      shift_valid_2q <= shift_valid_q;
      shift_amount_2q <= shift_amount_q;
      sign_re_q <= c1_q.valid && !c1_q.iter0;
    end
  end

  // Sign read address, without reset so a strong flip-flop drives the RAM
  always_ff @(posedge clk_i) begin
    sign_raddr_q <= c1_q.edge_index;
  end

  // Memory ports
  assign issue_o = issue;
  assign app_read_o = issue || pass_read_i;
  assign app_read_column_o = issue ? rd_info_q.column : pass_read_column_i;
  assign q_we_o = c5_q.valid;
  assign q_waddr_o = q_tail_q;
  assign q_witer_o = c5_q.iter;
  assign sign_re_o = sign_re_q;
  assign sign_raddr_o = sign_raddr_q;
  assign sign_we_o = c5_q.valid;
  assign sign_waddr_o = c5_q.edge_index;
  assign sign_witer_o = c5_q.iter;

  // Rotation by the edge shift minus the stored rotation
  assign shift_valid_o = shift_valid_2q;
  assign shift_amount_o = shift_amount_2q;

  assign p1_ctl_o = '{
          valid: c2_q.valid,
          first: c2_q.first,
          last: c2_q.last,
          iter0: c2_q.iter0,
          odd: c2_q.layer[0],
          position: c2_q.position
      };

  assign open_o = c1_q.valid && c1_q.first;
  assign open_layer_o = c1_q.layer;
  assign open_iter_o = c1_q.iter;
  assign open_iter0_o = c1_q.iter0;
  assign close_o = c6_q.valid && c6_q.last;
  assign close_layer_o = c6_q.layer;
  assign close_iter_o = c6_q.iter;
  assign parity_o = c7_q.valid && c7_q.last;
  assign parity_odd_o = c7_q.iter_odd;
  assign app_check_o = c2_q.valid;
  assign app_check_iter_o = c2_q.iter;
  assign sign_check_o = c4_q.valid && !c4_q.iter0;
  assign sign_check_iter_o = c4_q.iter;

  assign busy_o = c0_q.valid || c1_q.valid || c2_q.valid || c3_q.valid || c4_q.valid || c5_q.valid ||
                  c6_q.valid || c7_q.valid;
  assign stall_o = stall_q;

  `CL_ASSERT_KNOWN(cl_ldpc_issue_command_known, {start_i, run_i, pop_i, write_valid_i})
  `CL_ASSERT(cl_ldpc_issue_credit_range, credit_q <= CreditBits'(CL_Q_DEPTH))
  `CL_ASSERT(cl_ldpc_issue_one_app_read, !(issue && pass_read_i))
  `CL_ASSERT(cl_ldpc_issue_sign_read, sign_re_q == (c2_q.valid && !c2_q.iter0))

endmodule
