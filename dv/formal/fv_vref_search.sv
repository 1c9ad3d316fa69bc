// One valley search of cl_vref_search against the ladder's valley arithmetic,
// alone after reset or right behind another search (BEHIND)
`include "fv_assert.svh"

module fv_vref_search
  import cl_pkg::*, cl_valley_pkg::*;
#(
    parameter bit BEHIND = 1'b0
) (
    input logic                                       clk_i,
    input logic                                       restart_i,
    input cl_count_t        [CL_SWEEP_SENSES_MAX-1:0] ones_i,
    input cl_valley_req_t                             request_i,
    input cl_count_t        [CL_SWEEP_SENSES_MAX-1:0] lead_ones_i,
    input cl_valley_req_t                             lead_request_i,
    input cl_valley_sweep_t                           sweep_i
);

  // The search ahead is taken first, and the checked one as soon as the
  // table port is free again
  localparam int unsigned LeadCycle = 1;
  localparam int unsigned LeadReadEnd = LeadCycle + CL_SWEEP_SENSES_MAX;
  localparam int unsigned LeadResponseCycle = LeadCycle + CL_VALLEY_SEARCH_LATENCY;
  localparam int unsigned RequestCycle = BEHIND ? LeadReadEnd + 1 : 1;
  localparam int unsigned ResponseCycle = RequestCycle + CL_VALLEY_SEARCH_LATENCY;
  localparam int unsigned Bins = CL_VALLEY_BINS;

  typedef logic [5:0] cycle_t;

  // Counts, requests and sweep step taken in reset, the searches after it
  logic                                       rst_ni;
  cl_count_t        [CL_SWEEP_SENSES_MAX-1:0] ones_q;
  cl_valley_req_t                             request_q;
  cl_count_t        [CL_SWEEP_SENSES_MAX-1:0] lead_ones_q;
  cl_valley_req_t                             lead_request_q;
  cl_valley_sweep_t                           sweep_q;
  cycle_t                                     cycle_q;

  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(restart_i),
      .rst_no   (rst_ni)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ones_q <= ones_i;
      request_q <= request_i;
      lead_ones_q <= lead_ones_i;
      lead_request_q <= lead_request_i;
      sweep_q <= sweep_i;
      cycle_q <= '0;
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // Design
  logic             request_due;
  logic             lead_due;
  logic             req_valid;
  cl_valley_req_t   req;
  logic             req_ready;
  logic             rsp_valid;
  cl_valley_rsp_t   rsp;
  logic             read_en;
  cl_valley_addr_t  read_addr;
  cl_valley_entry_t read_entry;
  logic             lead_reading;
  cl_valley_addr_t  base;
  cl_valley_addr_t  position;

  assign request_due = (cycle_q == cycle_t'(RequestCycle));
  assign lead_due = BEHIND && (cycle_q == cycle_t'(LeadCycle));
  assign req_valid = rst_ni && (request_due || lead_due);
  assign req = lead_due ? lead_request_q : request_q;

  cl_vref_search dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sweep_step_i      (sweep_q),
      .valley_req_valid_i(req_valid),
      .valley_req_ready_o(req_ready),
      .valley_req_i      (req),
      .valley_rsp_valid_o(rsp_valid),
      .valley_rsp_ready_i(1'b1),
      .valley_rsp_o      (rsp),
      .read_en_o         (read_en),
      .read_addr_o       (read_addr),
      .read_entry_i      (read_entry)
  );

  // The job's words of the count table, those of the search ahead while it
  // reads
  assign lead_reading = BEHIND && (cycle_q <= cycle_t'(LeadReadEnd));
  assign base = cl_valley_addr_t'(lead_reading ? lead_request_q.owner.job : request_q.owner.job)
      * cl_valley_addr_t'(CL_SWEEP_SENSES_MAX);
  assign position = read_addr - base;

  always_ff @(posedge clk_i) begin
    if (read_en && lead_reading) begin
      read_entry <= '{gen: lead_request_q.owner.gen, ones: lead_ones_q[position]};
    end else if (read_en) begin
      read_entry <= '{gen: request_q.owner.gen, ones: ones_q[position]};
    end
  end

  // Reference arithmetic of the ladder page: bins, smoothed bins and the
  // lowest smallest bin among the first n of each level slot
  typedef int slot_bins_t[CL_PAGE_LEVELS_MAX][Bins];

  int          levels;
  int          level_of  [CL_PAGE_LEVELS_MAX];
  slot_bins_t  gaps;
  slot_bins_t  smoothed;
  int          best_of   [CL_PAGE_LEVELS_MAX] [Bins+1];
  cl_offsets_t reference;

  always_comb begin
    unique case (request_q.page_type)
      CL_PAGE_LOWER: begin
        levels   = 2;
        level_of = '{0, 4, 0};
      end
      CL_PAGE_MIDDLE: begin
        levels   = 3;
        level_of = '{1, 3, 5};
      end
      default: begin
        levels   = 2;
        level_of = '{2, 6, 0};
      end
    endcase
  end

  always_comb begin
    for (int slot = 0; slot < CL_PAGE_LEVELS_MAX; slot++) begin
      for (int k = 0; k < Bins; k++) begin
        gaps[slot][k] = int'(ones_q[CL_SWEEP_POSITIONS*slot+k+1])
            - int'(ones_q[CL_SWEEP_POSITIONS*slot+k]);
        if (gaps[slot][k] < 0) gaps[slot][k] = -gaps[slot][k];
      end
      for (int k = 0; k < Bins; k++) begin
        smoothed[slot][k] = gaps[slot][(k > 0) ? k - 1 : 0] + gaps[slot][k]
            + gaps[slot][(k < Bins - 1) ? k + 1 : Bins - 1];
      end
      best_of[slot][0] = 0;
      best_of[slot][1] = 0;
      for (int k = 1; k < Bins; k++) begin
        best_of[slot][k+1] = best_of[slot][k];
        if (smoothed[slot][k] < smoothed[slot][best_of[slot][k]]) best_of[slot][k+1] = k;
      end
    end
  end

  always_comb begin
    int twice;
    int value;
    reference = request_q.center;
    for (int slot = 0; slot < CL_PAGE_LEVELS_MAX; slot++) begin
      if (slot < levels) begin
        // Twice the bin midpoint, (2 x best - 5) steps
        unique case (best_of[slot][Bins])
          0: twice = -5 * int'(sweep_q);
          1: twice = -3 * int'(sweep_q);
          2: twice = -int'(sweep_q);
          3: twice = int'(sweep_q);
          4: twice = 3 * int'(sweep_q);
          default: twice = 5 * int'(sweep_q);
        endcase
        value = int'(request_q.center[level_of[slot]]) + (twice >>> 1);
        if (value > 127) value = 127;
        if (value < -128) value = -128;
        reference[level_of[slot]] = cl_offset_t'(value);
      end
    end
  end

  logic response_due;
  logic lead_response_due;
  logic stage_checked;
  logic done_checked;

  assign response_due = (cycle_q == cycle_t'(ResponseCycle));
  assign lead_response_due = BEHIND && (cycle_q == cycle_t'(LeadResponseCycle));

  // The checked search's first bin comes 4 cycles after its request, in the
  // cycle in which the search ahead is done
  assign stage_checked = (cycle_q >= cycle_t'(RequestCycle + 4));
  assign done_checked = (cycle_q >= cycle_t'(RequestCycle + 5));

`ifdef FORMAL
  // A restart leaves only stale data in the pipeline, and data registers
  // start free, so the proof runs without one
  always_comb begin
    assume (!restart_i);
    if (!rst_ni) assume ((request_i.page_type != 2'd3) && (lead_request_i.page_type != 2'd3));
    if (rst_ni) begin
      if (req_valid) assert (req_ready);
      if (!response_due && !lead_response_due) assert (!rsp_valid);
      if (lead_response_due) assert (rsp_valid && (rsp.owner == lead_request_q.owner));
      if (response_due) begin
        assert (rsp_valid && (rsp.owner == request_q.owner));
        assert (rsp.best == reference);
      end
    end
  end

  // Each pipeline stage against the same steps of the reference, which lets
  // the solver take the proof one stage at a time. Slots the page does not
  // read carry stale counts and are left out.
  logic bin_read;
  logic smooth_read;

  assign bin_read = stage_checked && (int'(dut.bin_slot_q) < levels);
  assign smooth_read = stage_checked && (int'(dut.smooth_slot_q) < levels);

  always_comb begin
    if (rst_ni) begin
      if (read_en) assert (int'(position) < CL_SWEEP_SENSES_MAX);
      if (dut.bin_valid_q && bin_read) begin
        assert (int'(dut.bin_q) == gaps[dut.bin_slot_q][dut.bin_index_q]);
      end
      if (dut.smooth_valid_q && smooth_read) begin
        assert (int'(dut.smooth_q) == smoothed[dut.smooth_slot_q][dut.smooth_index_q]);
        if (dut.smooth_index_q != '0) begin
          assert (int'(dut.min_bin_q) == best_of[dut.smooth_slot_q][dut.smooth_index_q]);
          assert (int'(dut.min_q) == smoothed[dut.smooth_slot_q][dut.min_bin_q]);
        end
      end
      if (dut.done_q && done_checked) begin
        for (int slot = 0; slot < CL_PAGE_LEVELS_MAX; slot++) begin
          if (slot < levels) begin
            assert (int'(dut.best_bin_q[slot]) == best_of[slot][Bins]);
          end
        end
      end
    end
  end
`else
  `FV_ASSERT(fv_vref_search_ready, req_valid |-> req_ready)
  `FV_ASSERT(fv_vref_search_quiet, !(response_due || lead_response_due) |-> !rsp_valid)
  `FV_ASSERT(fv_vref_search_lead_owner,
             lead_response_due |-> (rsp_valid && (rsp.owner == lead_request_q.owner)))
  `FV_ASSERT(fv_vref_search_owner, response_due |-> (rsp_valid && (rsp.owner == request_q.owner)))
  `FV_ASSERT(fv_vref_search_best, response_due |-> (rsp.best == reference))
`endif

endmodule
