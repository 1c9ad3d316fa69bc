// History table: retry entry of the last successful walk per block group and page type
//
// The table is a 768 x 5 1R1W RAM, cleared by a write pass after reset while
// every port is held off. The write port takes the clear pass, then updates
// from the scheduler, then software writes; the read port takes walk lookups
// before software reads. A software write that meets an update of the same
// entry is accepted and dropped, so the update is kept.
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
    logic                           sw_write_fire;
    logic [           AddrBits-1:0] clear_addr_q;
    logic [           AddrBits-1:0] upd_addr;
    logic [           AddrBits-1:0] lookup_addr;
    logic [           AddrBits-1:0] sw_addr;
    logic                           same_entry;
    logic                           ram_we;
    logic [           AddrBits-1:0] ram_waddr;
    logic [CL_RETRY_INDEX_BITS-1:0] ram_wdata;
    logic                           ram_re;
    logic [           AddrBits-1:0] ram_raddr;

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

    assign upd_addr = entry_addr(upd_i.group, upd_i.page_type);
    assign lookup_addr = entry_addr(lookup_group_i, lookup_page_type_i);
    assign sw_addr = entry_addr(sw_group_i, sw_page_type_i);
    // Compared on the fields, to keep the address adders out of the ready path
    assign same_entry = upd_valid_i && (upd_i.group == sw_group_i)
        && (upd_i.page_type == sw_page_type_i);

    assign upd_ready_o = !clear_q;
    assign lookup_ready_o = !clear_q;
    assign sw_ready_o = !clear_q && (sw_write_i ? (!upd_valid_i || same_entry) : !lookup_valid_i);
    assign sw_write_fire = sw_valid_i && sw_ready_o && sw_write_i && !upd_valid_i;
    assign sw_read_fire = sw_valid_i && sw_ready_o && !sw_write_i;

    // Write port
    always_comb begin
      ram_we = 1'b1;
      ram_waddr = clear_addr_q;
      ram_wdata = '0;
      if (clear_q) begin
        ram_we = 1'b1;
      end else if (upd_valid_i) begin
        ram_waddr = upd_addr;
        ram_wdata = upd_i.entry;
      end else if (sw_write_fire) begin
        ram_waddr = sw_addr;
        ram_wdata = sw_entry_i;
      end else begin
        ram_we = 1'b0;
      end
    end

    // Read port
    assign ram_re = (lookup_valid_i && lookup_ready_o) || sw_read_fire;
    assign ram_raddr = lookup_valid_i ? lookup_addr : sw_addr;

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

    `CL_ASSERT(cl_sense_hist_update_range, upd_valid_i |-> (2'(upd_i.page_type) != 2'd3))
    `CL_ASSERT(cl_sense_hist_lookup_range, lookup_valid_i |-> (2'(lookup_page_type_i) != 2'd3))
    `CL_ASSERT(cl_sense_hist_read_port_single, !(sw_read_fire && lookup_valid_i))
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

  // One response per software read, in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= sw_read_fire;
    end
  end

  assign sw_rsp_valid_o = rsp_valid_q;

  `CL_ASSERT_KNOWN(cl_sense_hist_valids_known, {upd_valid_i, lookup_valid_i, sw_valid_i})
  `CL_ASSERT(cl_sense_hist_response_for_read, sw_rsp_valid_o |-> $past(sw_valid_i && !sw_write_i))

endmodule
