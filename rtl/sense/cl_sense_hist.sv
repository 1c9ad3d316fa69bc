// History table: retry entry of the last successful walk per block group and page type
//
// The table is a 768 x 5 1R1W RAM, cleared by a write pass after reset while
// every port is held off. Updates from the scheduler and software requests
// each wait in a one-entry holding register, so neither ready depends on a
// valid in the same cycle. The write port takes the clear pass, then the held
// update, then a held software write; the read port takes walk lookups before
// a held software read. A held software write that meets a held update of the
// same entry is dropped, so the update is kept.
`include "cl_assert.svh"

module cl_sense_hist
  import cl_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      upd_valid_i,
    output logic                                      upd_ready_o,
    input  cl_hist_update_t                           upd_i,
    input  logic                                      lookup_valid_i,
    output logic                                      lookup_ready_o,
    input  logic            [      CL_GROUP_BITS-1:0] lookup_group_i,
    input  cl_page_type_e                             lookup_page_type_i,
    output logic            [CL_RETRY_INDEX_BITS-1:0] lookup_entry_o,
    input  logic                                      sw_valid_i,
    output logic                                      sw_ready_o,
    input  logic                                      sw_write_i,
    input  logic            [      CL_GROUP_BITS-1:0] sw_group_i,
    input  cl_page_type_e                             sw_page_type_i,
    input  logic            [CL_RETRY_INDEX_BITS-1:0] sw_entry_i,
    output logic                                      sw_rsp_valid_o,
    output logic            [CL_RETRY_INDEX_BITS-1:0] sw_rsp_entry_o
);

  localparam int unsigned Entries = CL_HISTORY_GROUPS * CL_PAGE_TYPES;
  localparam int unsigned AddrBits = $clog2(Entries);

  logic sw_read_fire;
  logic rsp_valid_q;

  if (CL_HISTORY_EN) begin : g_table
    logic                           clear_q;
    logic [           AddrBits-1:0] clear_addr_q;
    logic [           AddrBits-1:0] lookup_addr;
    logic                           ram_we;
    logic [           AddrBits-1:0] ram_waddr;
    logic [CL_RETRY_INDEX_BITS-1:0] ram_wdata;
    logic                           ram_re;
    logic [           AddrBits-1:0] ram_raddr;

    logic                           upd_held_q;
    logic [           AddrBits-1:0] upd_addr_q;
    logic [CL_RETRY_INDEX_BITS-1:0] upd_entry_q;
    logic                           upd_load;
    logic                           upd_take;

    logic                           sw_held_q;
    logic                           sw_write_q;
    logic [           AddrBits-1:0] sw_addr_q;
    logic [CL_RETRY_INDEX_BITS-1:0] sw_entry_q;
    logic                           sw_load;
    logic                           sw_take;
    logic                           sw_write_fire;
    logic                           sw_drop;
    logic                           same_entry;

    function automatic logic [AddrBits-1:0] entry_addr(logic [CL_GROUP_BITS-1:0] group,
                                                       cl_page_type_e page_type);
      return AddrBits'({group, 1'b0}) + AddrBits'(group) + AddrBits'(page_type);
    endfunction

    // Clear pass
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clear_q <= 1'b1;
        clear_addr_q <= '0;
      end else if (clear_q) begin
        clear_addr_q <= clear_addr_q + 1'b1;
        if (clear_addr_q == AddrBits'(Entries - 1)) clear_q <= 1'b0;
      end
    end

    // Update holding register. The held update owns the write port after the
    // clear pass, so it always leaves in the next cycle and the register is
    // ready whenever the clear pass is over.
    assign upd_take = upd_held_q;
    assign upd_ready_o = !clear_q;
    assign upd_load = upd_valid_i && upd_ready_o;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        upd_held_q <= 1'b0;
      end else begin
        upd_held_q <= upd_load;
      end
    end

    always_ff @(posedge clk_i) begin
      if (upd_load) begin
        upd_addr_q  <= entry_addr(upd_i.group, upd_i.page_type);
        upd_entry_q <= upd_i.entry;
      end
    end

    // Software holding register
    assign same_entry = upd_held_q && (upd_addr_q == sw_addr_q);
    assign sw_take = sw_held_q && (sw_write_q ? (!upd_held_q || same_entry) : !lookup_valid_i);
    assign sw_ready_o = !clear_q && (!sw_held_q || sw_take);
    assign sw_load = sw_valid_i && sw_ready_o;

    // A held update came in the same cycle as the held write or later, so on
    // one entry the update wins and the write is dropped
    assign sw_write_fire = sw_take && sw_write_q && !upd_held_q;
    assign sw_drop = sw_take && sw_write_q && same_entry;
    assign sw_read_fire = sw_take && !sw_write_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sw_held_q <= 1'b0;
      end else begin
        sw_held_q <= sw_load || (sw_held_q && !sw_take);
      end
    end

    always_ff @(posedge clk_i) begin
      if (sw_load) begin
        sw_write_q <= sw_write_i;
        sw_addr_q  <= entry_addr(sw_group_i, sw_page_type_i);
        sw_entry_q <= sw_entry_i;
      end
    end

    // Write port
    always_comb begin
      ram_we = 1'b1;
      ram_waddr = clear_addr_q;
      ram_wdata = '0;
      if (clear_q) begin
        ram_we = 1'b1;
      end else if (upd_take) begin
        ram_waddr = upd_addr_q;
        ram_wdata = upd_entry_q;
      end else if (sw_write_fire) begin
        ram_waddr = sw_addr_q;
        ram_wdata = sw_entry_q;
      end else begin
        ram_we = 1'b0;
      end
    end

    // Read port
    assign lookup_addr = entry_addr(lookup_group_i, lookup_page_type_i);
    assign lookup_ready_o = !clear_q;
    assign ram_re = (lookup_valid_i && lookup_ready_o) || sw_read_fire;
    assign ram_raddr = lookup_valid_i ? lookup_addr : sw_addr_q;

    cl_ram_1r1w #(
        .DEPTH(Entries),
        .WIDTH(CL_RETRY_INDEX_BITS)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (ram_re),
        .raddr_i(ram_raddr),
        .rdata_o(lookup_entry_o),
        .we_i   (ram_we),
        .waddr_i(ram_waddr),
        .wdata_i(ram_wdata)
    );

    assign sw_rsp_entry_o = lookup_entry_o;

    // Ranges and ports
    `CL_ASSERT(cl_sense_hist_update_range, upd_valid_i |-> (2'(upd_i.page_type) != 2'd3))
    `CL_ASSERT(cl_sense_hist_sw_range, sw_valid_i |-> (2'(sw_page_type_i) != 2'd3))
    `CL_ASSERT(cl_sense_hist_lookup_range, lookup_valid_i |-> (2'(lookup_page_type_i) != 2'd3))
    `CL_ASSERT(cl_sense_hist_read_port_single, !(sw_read_fire && lookup_valid_i))
    `CL_ASSERT_STABLE(cl_sense_hist_sw_stable, sw_valid_i, sw_ready_o, {
                      sw_write_i, sw_group_i, sw_page_type_i, sw_entry_i})

    // Holding registers
    `CL_ASSERT(cl_sense_hist_empty_in_clear, clear_q |-> !(upd_held_q || sw_held_q))
    `CL_ASSERT(cl_sense_hist_update_written,
               upd_held_q |-> (ram_we && (ram_waddr == upd_addr_q) && (ram_wdata == upd_entry_q)))
    `CL_ASSERT_STABLE(cl_sense_hist_sw_held_stable, sw_held_q, sw_take, {
                      sw_write_q, sw_addr_q, sw_entry_q})
    `CL_ASSERT(cl_sense_hist_no_ready_while_held, (sw_held_q && !sw_take) |-> !sw_ready_o)
    `CL_ASSERT(cl_sense_hist_write_once, !(sw_write_fire && sw_drop))
    `CL_ASSERT(cl_sense_hist_drop_same_entry, sw_drop |-> (upd_held_q && (ram_waddr == sw_addr_q)))
  end else begin : g_no_table
    logic up_q;

    // Without the table its addresses and data go nowhere
    wire  unused_inputs;
    assign unused_inputs = ^{upd_i, lookup_group_i, lookup_page_type_i, sw_group_i, sw_page_type_i,
                             sw_entry_i};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        up_q <= 1'b0;
      end else begin
        up_q <= 1'b1;
      end
    end

    assign upd_ready_o = up_q;
    assign lookup_ready_o = up_q;
    assign lookup_entry_o = '0;
    assign sw_ready_o = up_q;
    assign sw_read_fire = sw_valid_i && up_q && !sw_write_i;
    assign sw_rsp_entry_o = '0;
  end

  // One response per software read, in the cycle after it reads the table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= sw_read_fire;
    end
  end

  assign sw_rsp_valid_o = rsp_valid_q;

`ifndef CL_NO_ASSERT
  // Software reads taken and not yet answered, at most the held one and the
  // one taken in its place
  logic [1:0] reads_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_open_q <= '0;
    end else begin
      reads_open_q <= reads_open_q + 2'(sw_valid_i && sw_ready_o && !sw_write_i)
          - 2'(sw_rsp_valid_o);
    end
  end

  `CL_ASSERT(cl_sense_hist_response_for_read, sw_rsp_valid_o |-> (reads_open_q != '0))
  `CL_ASSERT(cl_sense_hist_reads_open_range, reads_open_q <= 2'd2)
`endif

  `CL_ASSERT_KNOWN(cl_sense_hist_valids_known, {upd_valid_i, lookup_valid_i, sw_valid_i})

endmodule
