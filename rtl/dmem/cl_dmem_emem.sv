// Private memories of one decoder engine
//
// The APP, Q FIFO, edge sign and compressed row memories sit behind SECDED
// wrappers, so read data comes two cycles after the read and a write lands
// one cycle after it is requested. An armed injection without at_iter flips
// bits of the next write into its memory. With at_iter it belongs to the
// next codeword this engine takes, and only a write of the requested
// iteration that the engine has decided to run takes it. When that decode
// ends short of the iteration the request is retired as missed. Both reports
// leave through registers, one cycle after the write or the decode end.
`include "cl_assert.svh"

module cl_dmem_emem
  import cl_pkg::*;
  import cl_ldpc_pkg::*;
#(
    parameter logic ENGINE = 1'b0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cl_emem_req_t               req_i,
    output cl_emem_rsp_t               rsp_o,
    input  logic                       take_i,
    input  logic                       take_bank_i,
    input  logic                       release_i,
    input  logic                       release_bank_i,
    input  cl_inject_t                 inject_i,
    output logic                       inject_done_o,
    output logic                       inject_missed_o,
    output logic         [CL_MEMS-1:0] corrected_o,
    output logic         [CL_MEMS-1:0] uncorrected_o
);

  localparam int unsigned QGroupWidth = CL_Q_WIDTH / CL_LANE_GROUPS;
  localparam int unsigned AppGroupWidth = CL_APP_WIDTH / CL_LANE_GROUPS;

  typedef logic [CL_APP_WIDTH-1:0] app_bits_t;
  typedef logic [CL_Q_WIDTH-1:0] q_bits_t;

  app_bits_t                      app_rdata;
  app_bits_t                      app_wdata;
  q_bits_t                        q_wdata;
  q_bits_t                        q_rdata;

  // Injection
  logic                           inject_ready;
  logic                           inject_open;
  logic                           inject_take;
  logic                           inject_miss;
  logic                           inject_done_q;
  logic                           inject_missed_q;
  logic                           iter_request;
  logic                           app_take;
  logic                           q_take;
  logic                           sign_take;
  logic                           row_take;
  logic      [               1:0] flip;

  logic                           app_corrected;
  logic                           app_uncorrected;
  logic      [CL_LANE_GROUPS-1:0] q_group_corrected;
  logic      [CL_LANE_GROUPS-1:0] q_group_uncorrected;
  logic                           q_corrected;
  logic                           sign_corrected;
  logic                           row_corrected;

  // The abort acknowledge is handled in cl_dmem
  wire                            unused_abort_ack;
  assign unused_abort_ack = ^req_i.abort_ack;

  assign inject_ready = inject_i.armed && (inject_i.engine == ENGINE);

  // The engine's write enables and iterations arrive late in the cycle, so
  // the reports are registered rather than passed from port to port. The
  // request stays armed in the cycle of its report, and nothing may take it
  // or retire it again then.
  assign inject_open = inject_ready && !(inject_done_q || inject_missed_q);
  assign iter_request = inject_ready && inject_i.at_iter && (inject_i.mem != CL_MEM_LLR) &&
                        (inject_i.mem <= CL_MEM_ROW);
  assign flip = {inject_i.double_bit, 1'b1};

  // Decode bound to an at_iter request. cl_regs drops armed for a cycle
  // after every ERR_INJECT write, so a new request always starts unbound.
  // APP writes of an iteration wait for the stop decision of the one before,
  // so the latest APP write iteration is one the engine has decided to run.
  // Q, sign and row writes run ahead of that decision and are held back
  // until it is known.
  logic     bound_q;
  logic     bound_bank_q;
  logic     retired_q;
  cl_iter_t confirmed_q;
  logic     app_iter_write;
  logic     decode_end;
  logic     iter_confirmed;

  assign app_iter_write = req_i.app.we && !req_i.app.init;
  assign decode_end = take_i || (release_i && (release_bank_i == bound_bank_q));
  assign iter_confirmed = bound_q && (inject_i.iter <= confirmed_q);
  assign inject_miss = inject_open && iter_request && bound_q && decode_end && !inject_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= 1'b0;
      bound_bank_q <= 1'b0;
      retired_q <= 1'b0;
      confirmed_q <= '0;
    end else if (!iter_request) begin
      bound_q   <= 1'b0;
      retired_q <= 1'b0;
    end else if (bound_q) begin
      if (decode_end) begin
        bound_q   <= 1'b0;
        retired_q <= 1'b1;
      end else if (app_iter_write && (req_i.app.iter > confirmed_q)) begin
        confirmed_q <= req_i.app.iter;
      end
    end else if (take_i && !retired_q) begin
      bound_q <= 1'b1;
      bound_bank_q <= take_bank_i;
      confirmed_q <= '0;
    end
  end

  assign app_take = inject_open && (inject_i.mem == CL_MEM_APP) && req_i.app.we &&
                    (!inject_i.at_iter ||
                     (bound_q && app_iter_write && (req_i.app.iter == inject_i.iter)));
  assign q_take = inject_open && (inject_i.mem == CL_MEM_Q) && req_i.q.we &&
                  (!inject_i.at_iter || (iter_confirmed && (req_i.q.iter == inject_i.iter)));
  assign sign_take = inject_open && (inject_i.mem == CL_MEM_SIGN) && req_i.sign.we &&
                     (!inject_i.at_iter || (iter_confirmed && (req_i.sign.iter == inject_i.iter)));
  assign row_take = inject_open && (inject_i.mem == CL_MEM_ROW) && req_i.row.we &&
                    (!inject_i.at_iter || (iter_confirmed && (req_i.row.iter == inject_i.iter)));
  assign inject_take = app_take || q_take || sign_take || row_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_done_q   <= 1'b0;
      inject_missed_q <= 1'b0;
    end else begin
      inject_done_q   <= inject_take;
      inject_missed_q <= inject_miss;
    end
  end

  assign inject_done_o   = inject_done_q;
  assign inject_missed_o = inject_missed_q;

  // APP values, one RAM per lane group with its own read request
  logic [CL_LANE_GROUPS-1:0] app_group_corrected;
  logic [CL_LANE_GROUPS-1:0] app_group_uncorrected;

  for (genvar g = 0; g < CL_LANE_GROUPS; g++) begin : g_app
    cl_ram_ecc_1r1w #(
        .DEPTH(CL_APP_DEPTH),
        .WIDTH(AppGroupWidth)
    ) u_app (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .re_i         (req_i.app.re[g]),
        .raddr_i      (req_i.app.raddr[g]),
        .rdata_o      (app_rdata[g*AppGroupWidth+:AppGroupWidth]),
        .we_i         (req_i.app.we),
        .waddr_i      (req_i.app.waddr),
        .wdata_i      (app_wdata[g*AppGroupWidth+:AppGroupWidth]),
        .inject_i     ((app_take && (g == 0)) ? flip : 2'b00),
        .corrected_o  (app_group_corrected[g]),
        .uncorrected_o(app_group_uncorrected[g])
    );
  end

  assign app_corrected = |app_group_corrected;
  assign app_uncorrected = |app_group_uncorrected;

  assign app_wdata = app_bits_t'(req_i.app.wdata);
  assign rsp_o.uncorrected.app = app_uncorrected;

  // An APP word written in the last iteration is read by the check sweep
  // and again by the output pass, so each faulty word is counted once until
  // it is written again
  logic app_counted_corrected;
  logic app_counted_uncorrected;

  cl_ecc_seen #(
      .WORDS       (CL_APP_DEPTH),
      .READ_LATENCY(CL_EMEM_READ_LATENCY)
  ) u_app_seen (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (req_i.app.we),
      .write_addr_i (req_i.app.waddr),
      .read_addr_i  (req_i.app.raddr[0]),
      .corrected_i  (app_corrected),
      .uncorrected_i(app_uncorrected),
      .corrected_o  (app_counted_corrected),
      .uncorrected_o(app_counted_uncorrected)
  );

  // Q FIFO storage, one RAM per lane group with its own read request
  assign q_wdata = q_bits_t'(req_i.q.wdata);

  for (genvar g = 0; g < CL_LANE_GROUPS; g++) begin : g_q
    cl_ram_ecc_1r1w #(
        .DEPTH(CL_Q_DEPTH),
        .WIDTH(QGroupWidth)
    ) u_q (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .re_i         (req_i.q.re[g]),
        .raddr_i      (req_i.q.raddr[g]),
        .rdata_o      (q_rdata[g*QGroupWidth+:QGroupWidth]),
        .we_i         (req_i.q.we),
        .waddr_i      (req_i.q.waddr),
        .wdata_i      (q_wdata[g*QGroupWidth+:QGroupWidth]),
        .inject_i     ((q_take && (g == 0)) ? flip : 2'b00),
        .corrected_o  (q_group_corrected[g]),
        .uncorrected_o(q_group_uncorrected[g])
    );
  end

  assign q_corrected = |q_group_corrected;
  assign rsp_o.uncorrected.q = |q_group_uncorrected;

  // Edge signs
  cl_ram_ecc_1r1w #(
      .DEPTH(CL_SIGN_DEPTH),
      .WIDTH(CL_SIGN_WIDTH)
  ) u_sign (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .re_i         (req_i.sign.re),
      .raddr_i      (req_i.sign.raddr),
      .rdata_o      (rsp_o.sign),
      .we_i         (req_i.sign.we),
      .waddr_i      (req_i.sign.waddr),
      .wdata_i      (req_i.sign.wdata),
      .inject_i     (sign_take ? flip : 2'b00),
      .corrected_o  (sign_corrected),
      .uncorrected_o(rsp_o.uncorrected.sign)
  );

  // Compressed rows, one bit plane of a layer per word
  cl_ram_ecc_1r1w #(
      .DEPTH(CL_MIN_DEPTH),
      .WIDTH(CL_MIN_WIDTH)
  ) u_min (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .re_i         (req_i.row.re),
      .raddr_i      (req_i.row.raddr),
      .rdata_o      (rsp_o.row),
      .we_i         (req_i.row.we),
      .waddr_i      (req_i.row.waddr),
      .wdata_i      (req_i.row.wdata),
      .inject_i     (row_take ? flip : 2'b00),
      .corrected_o  (row_corrected),
      .uncorrected_o(rsp_o.uncorrected.row)
  );

  assign rsp_o.app = cl_app_word_t'(app_rdata);
  assign rsp_o.q = cl_q_word_t'(q_rdata);

  // No engine abort is requested yet
  assign rsp_o.abort_req = '0;

  // Read events
  always_comb begin
    corrected_o = '0;
    uncorrected_o = '0;
    corrected_o[CL_MEM_APP] = app_counted_corrected;
    corrected_o[CL_MEM_Q] = q_corrected;
    corrected_o[CL_MEM_SIGN] = sign_corrected;
    corrected_o[CL_MEM_ROW] = row_corrected;
    uncorrected_o[CL_MEM_APP] = app_counted_uncorrected;
    uncorrected_o[CL_MEM_Q] = rsp_o.uncorrected.q;
    uncorrected_o[CL_MEM_SIGN] = rsp_o.uncorrected.sign;
    uncorrected_o[CL_MEM_ROW] = rsp_o.uncorrected.row;
  end

  `CL_ASSERT(cl_dmem_emem_app_raddr,
             req_i.app.re[0] |-> (req_i.app.raddr[0] < cl_app_addr_t'(CL_APP_DEPTH)))
  `CL_ASSERT(cl_dmem_emem_app_waddr,
             req_i.app.we |-> (req_i.app.waddr < cl_app_addr_t'(CL_APP_DEPTH)))
  `CL_ASSERT(cl_dmem_emem_sign_raddr,
             req_i.sign.re |-> (req_i.sign.raddr < cl_sign_addr_t'(CL_SIGN_DEPTH)))
  `CL_ASSERT(cl_dmem_emem_sign_waddr,
             req_i.sign.we |-> (req_i.sign.waddr < cl_sign_addr_t'(CL_SIGN_DEPTH)))
  `CL_ASSERT(cl_dmem_emem_min_raddr,
             req_i.row.re |-> (req_i.row.raddr < cl_min_addr_t'(CL_MIN_DEPTH)))
  `CL_ASSERT(cl_dmem_emem_min_waddr,
             req_i.row.we |-> (req_i.row.waddr < cl_min_addr_t'(CL_MIN_DEPTH)))
  `CL_ASSERT_KNOWN(cl_dmem_emem_enables_known, {req_i.app.re, req_i.app.we, req_i.q.re, req_i.q.we,
                                                req_i.sign.re, req_i.sign.we, req_i.row.re,
                                                req_i.row.we})
  `CL_ASSERT(cl_dmem_emem_one_injection, $onehot0({app_take, q_take, sign_take, row_take}))
  `CL_ASSERT(cl_dmem_emem_missed_alone, inject_missed_o |-> !inject_done_o)
  `CL_ASSERT(cl_dmem_emem_iter_take_bound, (inject_take && inject_i.at_iter) |-> bound_q)
  `CL_ASSERT(cl_dmem_emem_report_once, inject_done_q |=> !(inject_done_q || inject_missed_q))
  `CL_ASSERT_KNOWN(cl_dmem_emem_bind_known, {take_i, release_i, bound_q, inject_missed_o})
  `CL_ASSERT(cl_dmem_emem_q_copies, (req_i.q.re == '0) || (req_i.q.re == '1))
  `CL_ASSERT(
      cl_dmem_emem_app_copies,
      (req_i.app.re == '0) || ((req_i.app.re == '1) && (req_i.app.raddr == {CL_LANE_GROUPS{req_i.app.raddr[0]}})))
  `CL_ASSERT_INIT(cl_dmem_emem_app_groups, AppGroupWidth * CL_LANE_GROUPS == CL_APP_WIDTH)
  `CL_ASSERT_INIT(cl_dmem_emem_q_groups, QGroupWidth * CL_LANE_GROUPS == CL_Q_WIDTH)
  `CL_ASSERT_KNOWN(cl_dmem_emem_flags_known, {rsp_o.uncorrected, corrected_o})

endmodule
