// Banks of cl_dmem_dispatch: one decode per bank, and one load per request
// taken from the queue heads
`include "fv_assert.svh"

module fv_dmem_dispatch
  import cl_code_pkg::*;
  import cl_pkg::*;
(
    input logic                           clk_i,
    input cl_cfg_t                        cfg_i,
    input logic                           dec_req_valid_i,
    input cl_dec_req_t                    dec_req_i,
    input logic                           dmem_evt_ready_i,
    input logic                           load_ready_i,
    input logic                           load_done_valid_i,
    input cl_load_done_t                  load_done_i,
    input logic          [CL_ENGINES-1:0] eng_start_ready_i,
    input logic                           bank_release_valid_i,
    input cl_bank_t                       bank_release_i,
    input logic                           log_ready_i,
    input cl_inject_t                     inject_i,
    input cl_abort_t                      abort_i,
    input logic          [CL_ENGINES-1:0] eng_abort_ack_i
);

  localparam int unsigned Engines = CL_ENGINES;
  localparam int unsigned PerEngine = CL_BANKS_PER_ENGINE;
  localparam int unsigned Banks = Engines * PerEngine;

  logic rst_ni;

  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(1'b0),
      .rst_no   (rst_ni)
  );

  logic                        dec_req_ready;
  logic                        dmem_evt_valid;
  cl_dmem_evt_t                dmem_evt;
  logic                        load_valid;
  cl_load_cmd_t                load;
  logic                        load_done_ready;
  logic          [Engines-1:0] eng_start_valid;
  cl_eng_start_t [Engines-1:0] eng_start;
  logic                        log_valid;
  cl_log_t                     log;
  logic          [  Banks-1:0] bank_loading;
  logic          [  Banks-1:0] bank_decoding;
  logic                        abort_ack;
  logic          [Engines-1:0] eng_abort_valid;
  cl_jobref_t                  eng_abort_owner;

  // The loader completes only loads it was given, cl_post releases only a
  // decoding bank, one abort runs at a time, and an engine acknowledges only
  // a request
  logic          [  Banks-1:0] given_q;
  logic                        abort_busy_q;
  logic                        done_valid;
  logic                        release_valid;
  cl_abort_t                   abort;
  logic          [Engines-1:0] eng_abort_ack;

  assign done_valid = load_done_valid_i && given_q[load_done_i.bank];
  assign release_valid = bank_release_valid_i && bank_decoding[bank_release_i];
  assign abort = '{valid: abort_i.valid && !abort_busy_q, owner: abort_i.owner};
  assign eng_abort_ack = eng_abort_ack_i & eng_abort_valid;

  cl_dmem_dispatch u_dispatch (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .dec_req_valid_i     (dec_req_valid_i),
      .dec_req_ready_o     (dec_req_ready),
      .dec_req_i           (dec_req_i),
      .dmem_evt_valid_o    (dmem_evt_valid),
      .dmem_evt_ready_i    (dmem_evt_ready_i),
      .dmem_evt_o          (dmem_evt),
      .load_valid_o        (load_valid),
      .load_ready_i        (load_ready_i),
      .load_o              (load),
      .load_done_valid_i   (done_valid),
      .load_done_ready_o   (load_done_ready),
      .load_done_i         (load_done_i),
      .eng_start_valid_o   (eng_start_valid),
      .eng_start_ready_i   (eng_start_ready_i),
      .eng_start_o         (eng_start),
      .bank_release_valid_i(release_valid),
      .bank_release_i      (bank_release_i),
      .log_valid_o         (log_valid),
      .log_ready_i         (log_ready_i),
      .log_o               (log),
      .bank_loading_o      (bank_loading),
      .bank_decoding_o     (bank_decoding),
      .inject_i            (inject_i),
      .abort_i             (abort),
      .abort_ack_o         (abort_ack),
      .eng_abort_valid_o   (eng_abort_valid),
      .eng_abort_owner_o   (eng_abort_owner),
      .eng_abort_ack_i     (eng_abort_ack)
  );

  // Requests taken from the queue heads, and the owner each bank was given to
  logic                   allocate;
  cl_bank_t               alloc_bank;
  cl_jobref_t             alloc_owner;
  logic                   soft_take;
  logic                   hard_take;
  logic                   load_take;
  cl_jobref_t [Banks-1:0] holder_q;
  logic       [Banks-1:0] busy;

  assign allocate = u_dispatch.allocate;
  assign alloc_bank = u_dispatch.alloc_bank;
  assign alloc_owner = u_dispatch.head.ctx.owner;
  assign soft_take = u_dispatch.u_soft_queue.pop_valid_o && u_dispatch.u_soft_queue.pop_alive_o
      && u_dispatch.u_soft_queue.pop_ready_i;
  assign hard_take = u_dispatch.u_hard_queue.pop_valid_o && u_dispatch.u_hard_queue.pop_alive_o
      && u_dispatch.u_hard_queue.pop_ready_i;
  assign load_take = load_valid && load_ready_i;
  assign busy = ~u_dispatch.free_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      given_q <= '0;
      abort_busy_q <= 1'b0;
      holder_q <= '0;
    end else begin
      if (load_take) given_q[load.bank] <= 1'b1;
      if (done_valid && load_done_ready) given_q[load_done_i.bank] <= 1'b0;
      if (abort.valid) abort_busy_q <= 1'b1;
      else if (abort_ack) abort_busy_q <= 1'b0;
      if (allocate) holder_q[alloc_bank] <= alloc_owner;
    end
  end

  // Each bank is in exactly one state and is allocated only when free. From
  // allocation until it is free again, its load command and its engine
  // start carry the owner it was given to, and no second load of it goes to
  // the loader before the first completes. Every request taken live from a
  // queue head is one allocation, and every allocation one load command.
  logic one_state;
  logic alloc_free;
  logic load_holder;
  logic start_holder;
  logic context_kept;
  logic one_take;
  logic load_kept;
  logic load_once;

  always_comb begin
    one_state = 1'b1;
    context_kept = 1'b1;
    start_holder = 1'b1;
    for (int b = 0; b < Banks; b++) begin
      if ((32'(u_dispatch.free_q[b]) + 32'(u_dispatch.loading_q[b]) + 32'(u_dispatch.loaded_q[b])
           + 32'(u_dispatch.decoding_q[b])) != 1) begin
        one_state = 1'b0;
      end
      if (busy[b] && (u_dispatch.ctx_q[b].owner != holder_q[b])) context_kept = 1'b0;
    end
    for (int e = 0; e < Engines; e++) begin
      if (eng_start_valid[e] && (!busy[{e[0], eng_start[e].bank}]
                                 || (eng_start[e].ctx.owner != holder_q[{e[0], eng_start[e].bank}]))) begin
        start_holder = 1'b0;
      end
    end
  end

  assign alloc_free = !allocate || !busy[alloc_bank];
  assign load_holder = !load_valid || (busy[load.bank] && (load.owner == holder_q[load.bank]));
  assign one_take = (32'(soft_take) + 32'(hard_take)) == 32'(allocate);
  assign load_kept = !allocate || !load_valid || load_ready_i;
  assign load_once = !load_take || !given_q[load.bank];

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (one_state);
      assert (alloc_free);
      assert (load_holder);
      assert (start_holder);
      assert (context_kept);
      assert (one_take);
      assert (load_kept);
      assert (load_once);
      // Induction strengthening
      assert ((u_dispatch.loading_q & ~given_q) == (load_valid ? Banks'(1) << load.bank : '0));
      assert ((given_q & ~u_dispatch.loading_q) == '0);
    end
  end
`else
  `FV_ASSERT(fv_dmem_dispatch_one_state, one_state)
  `FV_ASSERT(fv_dmem_dispatch_alloc_free, alloc_free)
  `FV_ASSERT(fv_dmem_dispatch_load_holder, load_holder)
  `FV_ASSERT(fv_dmem_dispatch_start_holder, start_holder)
  `FV_ASSERT(fv_dmem_dispatch_context_kept, context_kept)
  `FV_ASSERT(fv_dmem_dispatch_one_take, one_take)
  `FV_ASSERT(fv_dmem_dispatch_load_kept, load_kept)
  `FV_ASSERT(fv_dmem_dispatch_load_once, load_once)
`endif

  wire unused_outputs;
  assign unused_outputs = ^{dec_req_ready, dmem_evt_valid, dmem_evt, log_valid, log,
                            eng_abort_owner};

endmodule
