// Check-node lanes of one lane group
//
// Phase 1 rebuilds the old message, forms Q, feeds the min finder and the row
// parity, and closes the row into one of two row buffers at the end of a
// layer. Phase 2 adds the new message to Q from the FIFO and saturates. The
// row memory moves one bit plane of a layer's rows per cycle: closed rows go
// out from the row buffers, and the next layer's old rows come in to a
// staging register while the current layer runs. The group registers its
// own copy of every control signal it fans out.
`include "cl_assert.svh"

module cl_ldpc_lanes
  import cl_pkg::*;
  import cl_ldpc_pkg::*;
#(
    parameter int unsigned LANES = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Control
    input cl_ldpc_p1_ctl_t    p1_ctl_i,
    input cl_ldpc_p2_ctl_t    p2_ctl_i,
    input cl_ldpc_stage_ctl_t stage_ctl_i,
    input cl_ldpc_store_ctl_t store_ctl_i,
    input logic               init_read_i,

    // APP and Q FIFO read requests, registered here for this group's RAMs
    input  logic         app_read_i,
    input  cl_app_addr_t app_read_column_i,
    output logic         app_re_o,
    output cl_app_addr_t app_raddr_o,
    input  logic         q_pop_i,
    input  cl_q_addr_t   q_head_i,
    output logic         q_re_o,
    output cl_q_addr_t   q_raddr_o,

    // Read data
    input cl_app_t    [            LANES-1:0] app_i,
    input logic       [            LANES-1:0] sign_i,
    input logic       [            LANES-1:0] min_i,
    input cl_q_lane_t [            LANES-1:0] q_i,
    input logic       [LANES*CL_LLR_BITS-1:0] llr_i,

    // Write data
    output cl_q_lane_t [LANES-1:0] q_o,
    output logic       [LANES-1:0] sign_o,
    output logic       [LANES-1:0] min_o,
    output cl_app_t    [LANES-1:0] app_o,

    // Early termination
    output logic parity_fail_o,
    output logic change_o
);

  localparam cl_mag_t MagMax = cl_mag_t'(CL_APP_MAX);
  localparam cl_row_t RowStart = '{sign_product: 1'b0, index: '0, min2: MagMax, min1: MagMax};
  localparam logic signed [CL_APP_BITS:0] SumMax = (CL_APP_BITS + 1)'(CL_APP_MAX);
  localparam cl_app_t AppMax = cl_app_t'(CL_APP_MAX);

  // Sum of an APP or Q value and a signed magnitude, clamped to +-63
  function automatic cl_app_t add_sat(cl_app_t value, cl_mag_t mag, logic subtract);
    logic signed [CL_APP_BITS:0] sum;
    logic signed [CL_APP_BITS:0] term;
    term = $signed({2'b00, mag});
    sum = subtract ? ($signed({value[CL_APP_BITS-1], value}) - term) :
        ($signed({value[CL_APP_BITS-1], value}) + term);
    if (sum > SumMax) return AppMax;
    if (sum < -SumMax) return -AppMax;
    return cl_app_t'(sum[CL_APP_BITS-1:0]);
  endfunction

  // norm(m) = (m + 2m) >> 2
  function automatic cl_mag_t norm(cl_mag_t mag);
    return cl_mag_t'(({2'b00, mag} + {1'b0, mag, 1'b0}) >> 2);
  endfunction

  function automatic cl_mag_t abs_mag(cl_app_t value);
    return cl_mag_t'(value[CL_APP_BITS-1] ? -value : value);
  endfunction

  typedef struct packed {
    logic         valid;
    logic         first;
    logic         last;
    logic         odd;
    cl_position_t position;
  } c4_t;

  typedef struct packed {
    logic valid;
    logic last;
    logic odd;
  } c5_t;

  // Local control copies
  cl_ldpc_p1_ctl_t    c2_q;
  cl_ldpc_p1_ctl_t    c3_q;
  c4_t                c4_q;
  c5_t                c5_q;
  cl_ldpc_p2_ctl_t    d1_q;
  logic               d2_valid_q;
  logic               init_1_q;
  logic               init_2_q;
  cl_ldpc_stage_ctl_t stage_q;
  cl_ldpc_store_ctl_t store_q;
  logic               app_re_q;
  cl_app_addr_t       app_raddr_q;
  logic               q_re_q;
  cl_q_addr_t         q_raddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_q <= '0;
      c3_q <= '0;
      c4_q <= '0;
      c5_q <= '0;
      d1_q <= '0;
      d2_valid_q <= 1'b0;
      init_1_q <= 1'b0;
      init_2_q <= 1'b0;
      stage_q <= '0;
      store_q <= '0;
      app_re_q <= 1'b0;
      q_re_q <= 1'b0;
    end else begin
      c2_q <= p1_ctl_i;
      c3_q <= c2_q;
      c4_q <= '{
          valid: c3_q.valid,
          first: c3_q.first,
          last: c3_q.last,
          odd: c3_q.odd,
          position: c3_q.position
      };
      c5_q <= '{valid: c4_q.valid, last: c4_q.last, odd: c4_q.odd};
      d1_q <= p2_ctl_i;
      d2_valid_q <= d1_q.valid;
      init_1_q <= init_read_i;
      init_2_q <= init_1_q;
      stage_q <= stage_ctl_i;
      store_q <= store_ctl_i;
      app_re_q <= app_read_i;
      q_re_q <= q_pop_i;
    end
  end

  // Read addresses, used only with their enables. They have no reset, so
  // they map to the strong plain flip-flops that drive this group's macros.
  always_ff @(posedge clk_i) begin
    app_raddr_q <= app_read_column_i;
    q_raddr_q   <= q_head_i;
  end

  // Lane state
  cl_row_t [LANES-1:0]            stage_row_q;
  cl_row_t [LANES-1:0]            old_row_q;
  logic    [LANES-1:0]            store_bit_q;
  cl_app_t [LANES-1:0]            q_q;
  logic    [LANES-1:0]            hard_q;
  cl_row_t [LANES-1:0]            finder_q;
  logic    [LANES-1:0]            parity_q;
  cl_row_t [      1:0][LANES-1:0] row_q;
  cl_app_t [LANES-1:0]            app_q;
  logic    [LANES-1:0]            app_hard_q;
  logic                           parity_fail_q;
  logic                           change_q;

  cl_app_t [LANES-1:0]            q_d;
  cl_row_t [LANES-1:0]            finder_d;
  logic    [LANES-1:0]            parity_d;
  cl_app_t [LANES-1:0]            app_d;

  // Old rows of the next layer, one plane per cycle from the row memory
  always_ff @(posedge clk_i) begin
    if (stage_q.valid) begin
      for (int unsigned r = 0; r < LANES; r++) stage_row_q[r][stage_q.plane] <= min_i[r];
    end
  end

  // Old row of the layer entering phase 1
  always_ff @(posedge clk_i) begin
    if (c2_q.valid && c2_q.first && !c2_q.iter0) old_row_q <= stage_row_q;
  end

  // Q from the rotated APP value and the old message
  always_comb begin
    for (int unsigned r = 0; r < LANES; r++) begin
      cl_row_t row;
      cl_mag_t mag;
      logic    negative;
      row = old_row_q[r];
      mag = (c3_q.position == row.index) ? row.min2 : row.min1;
      negative = row.sign_product ^ sign_i[r];
      q_d[r] = c3_q.iter0 ? app_i[r] : add_sat(app_i[r], mag, !negative);
    end
  end

  always_ff @(posedge clk_i) begin
    if (c3_q.valid) begin
      q_q <= q_d;
      for (int unsigned r = 0; r < LANES; r++) begin
        hard_q[r] <= cl_ldpc_hard(app_i[r]);
      end
    end
  end

  // Min finder and row parity
  always_comb begin
    for (int unsigned r = 0; r < LANES; r++) begin
      cl_row_t base;
      cl_mag_t mag;
      base = c4_q.first ? RowStart : finder_q[r];
      mag = abs_mag(q_q[r]);
      finder_d[r] = base;
      if (mag < base.min1) begin
        finder_d[r].min2  = base.min1;
        finder_d[r].min1  = mag;
        finder_d[r].index = c4_q.position;
      end else if (mag < base.min2) begin
        finder_d[r].min2 = mag;
      end
      finder_d[r].sign_product = base.sign_product ^ cl_ldpc_hard(q_q[r]);
      parity_d[r] = (c4_q.first ? 1'b0 : parity_q[r]) ^ hard_q[r];
    end
  end

  always_ff @(posedge clk_i) begin
    if (c4_q.valid) begin
      finder_q <= finder_d;
      parity_q <= parity_d;
    end
  end

  // Row close, one buffer per layer parity
  always_ff @(posedge clk_i) begin
    if (c5_q.valid && c5_q.last) begin
      for (int unsigned r = 0; r < LANES; r++) begin
        row_q[c5_q.odd][r] <= '{
            sign_product: finder_q[r].sign_product,
            index: finder_q[r].index,
            min2: norm(finder_q[r].min2),
            min1: norm(finder_q[r].min1)
        };
      end
    end
  end

  // New APP value, or the channel LLR during initialization
  always_comb begin
    for (int unsigned r = 0; r < LANES; r++) begin
      cl_row_t row;
      cl_mag_t mag;
      logic    negative;
      row = row_q[d1_q.odd][r];
      mag = (d1_q.position == row.index) ? row.min2 : row.min1;
      negative = row.sign_product ^ cl_ldpc_hard(q_i[r].q);
      if (init_2_q) begin
        app_d[r] = cl_app_t'($signed(llr_i[r*CL_LLR_BITS+:CL_LLR_BITS]));
      end else begin
        app_d[r] = add_sat(q_i[r].q, mag, negative);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (d1_q.valid || init_2_q) begin
      app_q <= app_d;
      for (int unsigned r = 0; r < LANES; r++) begin
        app_hard_q[r] <= q_i[r].hard;
      end
    end
  end

  // Early termination flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_fail_q <= 1'b0;
      change_q <= 1'b0;
    end else begin
      parity_fail_q <= c5_q.valid && c5_q.last && (|parity_q);
      change_q <= 1'b0;
      for (int unsigned r = 0; r < LANES; r++) begin
        if (d2_valid_q && (cl_ldpc_hard(app_q[r]) != app_hard_q[r])) change_q <= 1'b1;
      end
    end
  end

  // One plane of a closed row, registered on its way to the row memory
  always_ff @(posedge clk_i) begin
    if (store_q.valid) begin
      for (int unsigned r = 0; r < LANES; r++)
      store_bit_q[r] <= row_q[store_q.odd][r][store_q.plane];
    end
  end

  // Write data
  always_comb begin
    for (int unsigned r = 0; r < LANES; r++) begin
      q_o[r] = '{hard: hard_q[r], q: q_q[r]};
      sign_o[r] = cl_ldpc_hard(q_q[r]);
    end
  end

  assign min_o = store_bit_q;
  assign app_re_o = app_re_q;
  assign app_raddr_o = app_raddr_q;
  assign q_re_o = q_re_q;
  assign q_raddr_o = q_raddr_q;

  assign app_o = app_q;
  assign parity_fail_o = parity_fail_q;
  assign change_o = change_q;

  // Saturation ranges
  function automatic logic in_range(cl_app_t [LANES-1:0] values);
    for (int unsigned r = 0; r < LANES; r++) begin
      if ((values[r] > AppMax) || (values[r] < -AppMax)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The LLR capture is two registers after the bank read
  `CL_ASSERT_INIT(cl_ldpc_lanes_llr_latency, CL_LLR_READ_LATENCY == 2)
  `CL_ASSERT_KNOWN(cl_ldpc_lanes_p1_known, p1_ctl_i.valid)
  `CL_ASSERT_KNOWN(cl_ldpc_lanes_p2_known, p2_ctl_i.valid)
  `CL_ASSERT_KNOWN(cl_ldpc_lanes_q_pop_known, {app_read_i, q_pop_i})
  `CL_ASSERT(cl_ldpc_lanes_q_range, c4_q.valid |-> in_range(q_q))
  `CL_ASSERT(cl_ldpc_lanes_app_range, d2_valid_q |-> in_range(app_q))
  `CL_ASSERT(cl_ldpc_lanes_one_writer, !(d1_q.valid && init_2_q))
  `CL_ASSERT(cl_ldpc_lanes_stage_plane,
             stage_q.valid |-> (stage_q.plane < cl_row_plane_t'(CL_ROW_BITS)))
  `CL_ASSERT(cl_ldpc_lanes_store_plane,
             store_q.valid |-> (store_q.plane < cl_row_plane_t'(CL_ROW_BITS)))
  // A row buffer is not closed while its planes go out to the row memory
  `CL_ASSERT(cl_ldpc_lanes_store_free,
             (c5_q.valid && c5_q.last) |-> !(store_q.valid && (store_q.odd == c5_q.odd)))
  // A row buffer is never closed while phase 2 still reads it
  `CL_ASSERT(cl_ldpc_lanes_row_free,
             (c5_q.valid && c5_q.last) |=> !(d1_q.valid && (d1_q.odd == $past(c5_q.odd))))

endmodule
