// Compressed-row streams of one engine
//
// The first edge of a layer starts reading the next layer's old rows, one
// bit plane per cycle, into the staging registers of the lanes. A row closed
// at the end of a layer goes out from its row buffer to the row memory, also
// one plane per cycle, and is written two cycles after the lanes select it.
`include "cl_assert.svh"

module cl_ldpc_rows
  import cl_code_pkg::*;
  import cl_pkg::*;
  import cl_ldpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,

    // First edge of a layer, one cycle after its APP read
    input logic      open_i,
    input cl_layer_t open_layer_i,
    input cl_iter_t  open_iter_i,
    input logic      open_iter0_i,

    // Row closed at the end of a layer
    input logic      close_i,
    input cl_layer_t close_layer_i,
    input cl_iter_t  close_iter_i,

    // Row memory
    output logic         min_re_o,
    output cl_min_addr_t min_raddr_o,
    output logic         min_we_o,
    output cl_min_addr_t min_waddr_o,
    output cl_iter_t     min_witer_o,

    // Lanes
    output cl_ldpc_stage_ctl_t stage_ctl_o,
    output cl_ldpc_store_ctl_t store_ctl_o,

    // Staged plane in the SECDED check, for the error flag
    output logic     stage_check_o,
    output cl_iter_t stage_iter_o
);

  localparam cl_layer_t LastLayer = cl_layer_t'(CL_LAYERS - 1);
  localparam cl_row_plane_t LastPlane = cl_row_plane_t'(CL_ROW_BITS - 1);

  // Plane p of layer k is word k * CL_ROW_BITS + p of the row memory
  function automatic cl_min_addr_t row_address(cl_layer_t layer, cl_row_plane_t plane);
    return cl_min_addr_t'(layer) * cl_min_addr_t'(CL_ROW_BITS) + cl_min_addr_t'(plane);
  endfunction

  // Old rows of the next layer, streamed into the staging registers
  logic                     stage_busy_q;
  logic                     stage_full_q;
  cl_layer_t                stage_layer_q;
  cl_row_plane_t            stage_plane_q;
  cl_iter_t                 stage_iter_q;
  cl_min_addr_t             stage_addr_q;
  logic               [1:0] stage_read_q;
  cl_ldpc_stage_ctl_t       stage_ctl_q;

  // Closed rows, streamed out to the row memory a plane per cycle
  logic                     store_busy_q;
  logic                     store_odd_q;
  cl_layer_t                store_layer_q;
  cl_row_plane_t            store_plane_q;
  cl_iter_t                 store_iter_q;
  logic               [1:0] store_we_q;
  cl_min_addr_t       [1:0] store_addr_q;
  cl_iter_t           [1:0] store_witer_q;

  logic                     stage_start;
  cl_layer_t                stage_next;

  // Old rows are needed from the second iteration on
  assign stage_start = open_i && (!open_iter0_i || (open_layer_i == LastLayer));
  assign stage_next  = (open_layer_i == LastLayer) ? '0 : open_layer_i + 1'b1;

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
        stage_layer_q <= stage_next;
        stage_plane_q <= '0;
        stage_iter_q  <= (open_layer_i == LastLayer) ? open_iter_i + 1'b1 : open_iter_i;
      end else if (stage_busy_q) begin
        stage_plane_q <= stage_plane_q + 1'b1;
        if (stage_plane_q == LastPlane) begin
          stage_busy_q <= 1'b0;
          stage_full_q <= 1'b1;
        end
      end

      // Row stores, written two cycles after the lanes see the plane
      if (close_i) begin
        store_busy_q  <= 1'b1;
        store_odd_q   <= close_layer_i[0];
        store_layer_q <= close_layer_i;
        store_plane_q <= '0;
        store_iter_q  <= close_iter_i;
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

  // Staging read address, used only with the read enable. It has no reset,
  // so a strong flip-flop drives the row memory.
  always_ff @(posedge clk_i) begin
    if (!start_i) begin
      if (stage_start) begin
        stage_addr_q <= row_address(stage_next, '0);
      end else if (stage_busy_q) begin
        stage_addr_q <= stage_addr_q + 1'b1;
      end
    end
  end

  assign min_re_o = stage_busy_q;
  assign min_raddr_o = stage_addr_q;
  assign min_we_o = store_we_q[1];
  assign min_waddr_o = store_addr_q[1];
  assign min_witer_o = store_witer_q[1];

  assign stage_ctl_o = stage_ctl_q;
  assign store_ctl_o = '{valid: store_busy_q, odd: store_odd_q, plane: store_plane_q};

  assign stage_check_o = stage_read_q[1];
  assign stage_iter_o = stage_iter_q;

  // A layer's old rows are staged before its first edge, and a store ends
  // before the next row closes
  `CL_ASSERT(cl_ldpc_rows_stage_ready,
             (open_i && !open_iter0_i) |-> (stage_full_q && (stage_layer_q == open_layer_i)))
  `CL_ASSERT(cl_ldpc_rows_stage_single, stage_start |-> !stage_busy_q)
  `CL_ASSERT(cl_ldpc_rows_store_single, close_i |-> !store_busy_q)
  `CL_ASSERT(cl_ldpc_rows_rw_apart,
             (stage_busy_q && (store_busy_q || (|store_we_q))) |-> (stage_layer_q != store_layer_q))
  `CL_ASSERT(cl_ldpc_rows_stage_address, stage_busy_q |-> (stage_addr_q == row_address(
                                         stage_layer_q, stage_plane_q)))
  `CL_ASSERT_KNOWN(cl_ldpc_rows_command_known, {start_i, open_i, close_i})

endmodule
