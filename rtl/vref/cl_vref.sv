// Ones counts of every sense and the valley search
//
// cl_vref_count counts the ones of each sense on the tap and reports them to
// cl_sense. The counts of the valley sweep roles are also kept per job in
// cl_vref_table, where cl_vref_search reads them on a request from cl_sched.
`include "cl_assert.svh"

module cl_vref
  import cl_pkg::*, cl_valley_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cl_cfg_t        cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           tap_valid_i,
    input  logic           tap_ready_i,
    input  cl_sense_tap_t  tap_i,
    output logic           count_valid_o,
    output cl_vref_count_t count_o,
    input  logic           valley_req_valid_i,
    output logic           valley_req_ready_o,
    input  cl_valley_req_t valley_req_i,
    output logic           valley_rsp_valid_o,
    input  logic           valley_rsp_ready_i,
    output cl_valley_rsp_t valley_rsp_o
);

  logic             count_valid;
  cl_vref_count_t   count;
  logic             read_en;
  cl_valley_addr_t  read_addr;
  cl_valley_entry_t read_entry;

  // Ones counters
  cl_vref_count u_count (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tap_valid_i  (tap_valid_i),
      .tap_ready_i  (tap_ready_i),
      .tap_i        (tap_i),
      .count_valid_o(count_valid),
      .count_o      (count)
  );

  assign count_valid_o = count_valid;
  assign count_o = count;

  // Sweep count table
  cl_vref_table u_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .count_valid_i(count_valid),
      .count_i      (count),
      .read_en_i    (read_en),
      .read_addr_i  (read_addr),
      .read_entry_o (read_entry)
  );

  // Valley search
  cl_vref_search u_search (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .sweep_step_i      (cfg_i.sweep_step),
      .valley_req_valid_i(valley_req_valid_i),
      .valley_req_ready_o(valley_req_ready_o),
      .valley_req_i      (valley_req_i),
      .valley_rsp_valid_o(valley_rsp_valid_o),
      .valley_rsp_ready_i(valley_rsp_ready_i),
      .valley_rsp_o      (valley_rsp_o),
      .read_en_o         (read_en),
      .read_addr_o       (read_addr),
      .read_entry_i      (read_entry)
  );

`ifndef CL_NO_ASSERT
  // Shadow of the table: which words were written, and for which generation,
  // since the job's last search. A search clears its job, so every search
  // needs a sweep of its own.
  localparam int unsigned TwoLevelRoles = 2 * CL_SWEEP_POSITIONS;
  localparam int unsigned SweepBits = $clog2(CL_SWEEP_SENSES_MAX);

  logic     [  CL_JOBS-1:0][CL_SWEEP_SENSES_MAX-1:0] written_q;
  cl_gen_t  [  CL_JOBS-1:0][CL_SWEEP_SENSES_MAX-1:0] written_gen_q;
  cl_role_t                                          sweep_index;
  logic     [SweepBits-1:0]                          sweep_slot;
  logic                                              sweep_write;
  logic                                              req_fire;
  logic                                              sweep_done;

  assign sweep_index = count.role - CL_ROLE_VALLEY_BASE;
  assign sweep_write = count_valid && count.ok && (count.role >= CL_ROLE_VALLEY_BASE)
      && (sweep_index < cl_role_t'(CL_SWEEP_SENSES_MAX));
  assign sweep_slot = SweepBits'(sweep_index);
  assign req_fire = valley_req_valid_i && valley_req_ready_o;

  always_comb begin
    sweep_done = 1'b1;
    for (int unsigned index = 0; index < CL_SWEEP_SENSES_MAX; index++) begin
      if ((index < TwoLevelRoles) || (valley_req_i.page_type == CL_PAGE_MIDDLE)) begin
        if (!written_q[valley_req_i.owner.job][index]
            || (written_gen_q[valley_req_i.owner.job][index] != valley_req_i.owner.gen)) begin
          sweep_done = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      if (req_fire) written_q[valley_req_i.owner.job] <= '0;
      if (sweep_write) written_q[count.owner.job][sweep_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sweep_write) written_gen_q[count.owner.job][sweep_slot] <= count.owner.gen;
  end

  `CL_ASSERT(cl_vref_sweep_complete, req_fire |-> sweep_done)
`endif

endmodule
