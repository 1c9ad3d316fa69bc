// Formal harness of one valley search, with the arithmetic of doc/ladder.rst
module cl_fv_vref_search
  import cl_pkg::*, cl_valley_pkg::*;
(
    input logic clk_i
);

  localparam int unsigned RequestCycle = 2;
  localparam int unsigned ResponseCycle = RequestCycle + CL_VALLEY_SEARCH_LATENCY;

  // Counts, request and sweep step start free and keep their value
  cl_count_t        [CL_SWEEP_SENSES_MAX-1:0] ones;
  cl_valley_req_t                             request;
  cl_valley_sweep_t                           sweep;

  always_ff @(posedge clk_i) begin
    ones <= ones;
    request <= request;
    sweep <= sweep;
  end

  logic [5:0] cycle_q = '0;
  logic       rst_ni;

  always_ff @(posedge clk_i) begin
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  assign rst_ni = cycle_q != '0;

  // Design
  logic             req_valid;
  logic             req_ready;
  logic             rsp_valid;
  cl_valley_rsp_t   rsp;
  logic             read_en;
  cl_valley_addr_t  read_addr;
  cl_valley_entry_t read_entry;
  cl_valley_addr_t  base;

  assign req_valid = cycle_q == 6'(RequestCycle);
  assign base = cl_valley_addr_t'(request.owner.job) * cl_valley_addr_t'(CL_SWEEP_SENSES_MAX);

  cl_vref_search dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sweep_step_i      (sweep),
      .valley_req_valid_i(req_valid),
      .valley_req_ready_o(req_ready),
      .valley_req_i      (request),
      .valley_rsp_valid_o(rsp_valid),
      .valley_rsp_ready_i(1'b1),
      .valley_rsp_o      (rsp),
      .read_en_o         (read_en),
      .read_addr_o       (read_addr),
      .read_entry_i      (read_entry)
  );

  // The job's words of the table
  always_ff @(posedge clk_i) begin
    if (read_en) begin
      read_entry <= '{gen: request.owner.gen, ones: ones[read_addr-base]};
    end
  end

  // Reference, written from the ladder page
  function automatic cl_offsets_t reference();
    int levels[3];
    int count;
    int gaps[6];
    int smoothed[6];
    int best;
    int twice;
    int value;
    cl_offsets_t result;
    result = request.center;
    unique case (request.page_type)
      CL_PAGE_LOWER: begin
        levels = '{0, 4, 0};
        count  = 2;
      end
      CL_PAGE_MIDDLE: begin
        levels = '{1, 3, 5};
        count  = 3;
      end
      default: begin
        levels = '{2, 6, 0};
        count  = 2;
      end
    endcase
    for (int j = 0; j < 3; j++) begin
      if (j < count) begin
        for (int k = 0; k < 6; k++) begin
          gaps[k] = int'(ones[7*j+k+1]) - int'(ones[7*j+k]);
          if (gaps[k] < 0) gaps[k] = -gaps[k];
        end
        for (int k = 0; k < 6; k++) begin
          smoothed[k] = gaps[(k>0)?k-1 : 0] + gaps[k] + gaps[(k<5)?k+1 : 5];
        end
        best = 0;
        for (int k = 1; k < 6; k++) begin
          if (smoothed[k] < smoothed[best]) best = k;
        end
        // Twice the bin midpoint, (2 x best - 5) steps
        unique case (best)
          0: twice = -5 * int'(sweep);
          1: twice = -3 * int'(sweep);
          2: twice = -int'(sweep);
          3: twice = int'(sweep);
          4: twice = 3 * int'(sweep);
          default: twice = 5 * int'(sweep);
        endcase
        value = int'(request.center[levels[j]]) + (twice >>> 1);
        if (value > 127) value = 127;
        if (value < -128) value = -128;
        result[levels[j]] = cl_offset_t'(value);
      end
    end
    return result;
  endfunction

  always_comb begin
    assume (request.page_type != 2'd3);
  end

  always_ff @(posedge clk_i) begin
    if (cycle_q == 6'(RequestCycle)) assert (req_ready);
    if (rst_ni && cycle_q != 6'(ResponseCycle)) assert (!rsp_valid);
    if (cycle_q == 6'(ResponseCycle)) begin
      assert (rsp_valid);
      assert (rsp.owner == request.owner);
`ifdef CL_FV_VALUE
      assert (rsp.best == reference());
`endif
    end
  end

endmodule
