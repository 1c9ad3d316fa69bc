// Decoder engine types and engine memory ports
package cl_ldpc_pkg;

  import cl_code_pkg::*;
  import cl_pkg::*;

  // Lane values
  typedef logic signed [CL_APP_BITS-1:0] cl_app_t;
  typedef logic [CL_MAG_BITS-1:0] cl_mag_t;
  typedef logic [CL_MAG_BITS-1:0] cl_position_t;
  typedef logic [CL_Z_BITS-1:0] cl_shift_t;
  typedef logic [CL_Z-1:0] cl_lanes_t;

  // Compressed check message of one row
  typedef struct packed {
    logic         sign_product;
    cl_position_t index;
    cl_mag_t      min2;
    cl_mag_t      min1;
  } cl_row_t;

  localparam int unsigned CL_ROW_BITS = $bits(cl_row_t);
  localparam int unsigned CL_ROW_PLANE_BITS = $clog2(CL_ROW_BITS);

  // One bit of the compressed row in every lane
  typedef logic [CL_ROW_PLANE_BITS-1:0] cl_row_plane_t;

  // Hard decision of an APP or Q value
  function automatic logic cl_ldpc_hard(cl_app_t value);
    return value < cl_app_t'(0);
  endfunction

  // Q FIFO lane, Q with the hard decision of the APP value it came from
  typedef struct packed {
    logic    hard;
    cl_app_t q;
  } cl_q_lane_t;

  localparam int unsigned CL_Q_LANE_BITS = $bits(cl_q_lane_t);

  // Memory geometry, data bits only
  localparam int unsigned CL_APP_DEPTH = CL_COLUMNS;
  localparam int unsigned CL_APP_ADDR_BITS = $clog2(CL_APP_DEPTH);
  localparam int unsigned CL_APP_WIDTH = CL_Z * CL_APP_BITS;
  localparam int unsigned CL_Q_DEPTH = 64;
  localparam int unsigned CL_Q_ADDR_BITS = $clog2(CL_Q_DEPTH);
  localparam int unsigned CL_Q_WIDTH = CL_Z * CL_Q_LANE_BITS;
  localparam int unsigned CL_SIGN_DEPTH = CL_EDGES;
  localparam int unsigned CL_SIGN_ADDR_BITS = $clog2(CL_SIGN_DEPTH);
  localparam int unsigned CL_SIGN_WIDTH = CL_Z;
  localparam int unsigned CL_MIN_DEPTH = CL_LAYERS * CL_ROW_BITS;
  localparam int unsigned CL_MIN_ADDR_BITS = $clog2(CL_MIN_DEPTH);
  localparam int unsigned CL_MIN_WIDTH = CL_Z;

  typedef logic [CL_APP_ADDR_BITS-1:0] cl_app_addr_t;
  typedef logic [CL_Q_ADDR_BITS-1:0] cl_q_addr_t;
  typedef logic [CL_SIGN_ADDR_BITS-1:0] cl_sign_addr_t;
  typedef logic [CL_MIN_ADDR_BITS-1:0] cl_min_addr_t;

  typedef cl_app_t [CL_Z-1:0] cl_app_word_t;
  typedef cl_q_lane_t [CL_Z-1:0] cl_q_word_t;
  typedef logic [CL_SIGN_WIDTH-1:0] cl_sign_word_t;
  typedef logic [CL_MIN_WIDTH-1:0] cl_min_word_t;

  // Lane groups, each with its own copy of the lane control
  localparam int unsigned CL_LANE_GROUP = (CL_Z < 64) ? CL_Z : 64;
  localparam int unsigned CL_LANE_GROUPS = CL_Z / CL_LANE_GROUP;

  // Every write carries the decode iteration it belongs to, which error
  // injection matches. APP writes of the initialization belong to none.

  // APP memory, 1R1W, with a copy of the read request for the RAM of each
  // lane group
  typedef struct packed {
    logic [CL_LANE_GROUPS-1:0]         re;
    cl_app_addr_t [CL_LANE_GROUPS-1:0] raddr;
    logic                              we;
    cl_app_addr_t                      waddr;
    cl_app_word_t                      wdata;
    logic                              init;
    cl_iter_t                          iter;
  } cl_emem_app_req_t;

  // Q FIFO storage, 1R1W, with a copy of the read request for the RAM of
  // each lane group
  typedef struct packed {
    logic [CL_LANE_GROUPS-1:0]       re;
    cl_q_addr_t [CL_LANE_GROUPS-1:0] raddr;
    logic                            we;
    cl_q_addr_t                      waddr;
    cl_q_word_t                      wdata;
    cl_iter_t                        iter;
  } cl_emem_q_req_t;

  // Edge signs, 1R1W
  typedef struct packed {
    logic          re;
    cl_sign_addr_t raddr;
    logic          we;
    cl_sign_addr_t waddr;
    cl_sign_word_t wdata;
    cl_iter_t      iter;
  } cl_emem_sign_req_t;

  // Compressed rows, 1R1W, one bit plane of a layer's rows per word
  typedef struct packed {
    logic         re;
    cl_min_addr_t raddr;
    logic         we;
    cl_min_addr_t waddr;
    cl_min_word_t wdata;
    cl_iter_t     iter;
  } cl_emem_row_req_t;

  // Double-bit errors found by the SECDED check, one flag per memory, in
  // the cycle of the read data
  typedef struct packed {
    logic app;
    logic q;
    logic sign;
    logic row;
  } cl_emem_flags_t;

  // Abort of the codeword of one job generation, held until acknowledged
  typedef struct packed {
    logic       valid;
    cl_jobref_t owner;
  } cl_ldpc_abort_t;

  // Abort acknowledge, one cycle, with the bank of a stopped codeword
  typedef struct packed {
    logic ack;
    logic stopped;
    logic bank;
  } cl_ldpc_abort_ack_t;

  // The abort request and acknowledge travel with the memory ports, because
  // cl_dmem owns the banks that an abort frees
  typedef struct packed {
    cl_emem_app_req_t   app;
    cl_emem_q_req_t     q;
    cl_emem_sign_req_t  sign;
    cl_emem_row_req_t   row;
    cl_ldpc_abort_ack_t abort_ack;
  } cl_emem_req_t;

  // Read data, checked and corrected, two cycles after the read
  typedef struct packed {
    cl_app_word_t   app;
    cl_q_word_t     q;
    cl_sign_word_t  sign;
    cl_min_word_t   row;
    cl_emem_flags_t uncorrected;
    cl_ldpc_abort_t abort_req;
  } cl_emem_rsp_t;

  localparam int unsigned CL_EMEM_READ_LATENCY = 2;

  typedef logic [CL_SIGN_ADDR_BITS-1:0] cl_edge_index_t;
  typedef logic [2:0] cl_layer_t;

  // Next edge of the schedule, the first again after the last
  function automatic cl_edge_index_t cl_ldpc_next_edge(cl_edge_index_t index);
    return (index == cl_edge_index_t'(CL_EDGES - 1)) ? '0 : index + 1'b1;
  endfunction

  // Edge table entry
  typedef struct packed {
    cl_column_t   column;
    cl_shift_t    shift;
    cl_position_t position;
    cl_layer_t    layer;
    logic         first;
    logic         last;
    logic         iter_end;
  } cl_ldpc_edge_t;

  typedef cl_ldpc_edge_t [CL_EDGES-1:0] cl_ldpc_edge_rom_t;

  function automatic cl_ldpc_edge_rom_t cl_ldpc_edge_rom();
    cl_ldpc_edge_rom_t rom;
    for (int unsigned e = 0; e < CL_EDGES; e++) begin
      cl_layer_t layer;
      layer = '0;
      for (int unsigned k = 0; k < CL_LAYERS; k++) begin
        if (e >= CL_LAYER_START[k]) layer = cl_layer_t'(k);
      end
      rom[e].column = cl_column_t'(CL_EDGE_COLUMN[e]);
      rom[e].shift = CL_EDGE_SHIFT[e];
      rom[e].position = CL_EDGE_POSITION[e];
      rom[e].layer = layer;
      rom[e].first = (e == CL_LAYER_START[layer]);
      rom[e].last = (e == CL_LAYER_START[layer] + CL_LAYER_EDGES[layer] - 1);
      rom[e].iter_end = (e == CL_EDGES - 1);
    end
    return rom;
  endfunction

  // Phase-1 control seen by the lanes, one cycle after the APP read
  typedef struct packed {
    logic         valid;
    logic         first;
    logic         last;
    logic         iter0;
    logic         odd;
    cl_position_t position;
  } cl_ldpc_p1_ctl_t;

  // Phase-2 control seen by the lanes, in the cycle of the Q FIFO read
  typedef struct packed {
    logic         valid;
    logic         odd;
    cl_position_t position;
  } cl_ldpc_p2_ctl_t;

  // Compressed-row streams seen by the lanes: a staging load in the cycle of
  // the row memory read, a store of one plane of a closed row buffer
  typedef struct packed {
    logic          valid;
    cl_row_plane_t plane;
  } cl_ldpc_stage_ctl_t;

  typedef struct packed {
    logic          valid;
    logic          odd;
    cl_row_plane_t plane;
  } cl_ldpc_store_ctl_t;

endpackage
