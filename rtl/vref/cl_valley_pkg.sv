// Types and sizes of the sweep count table and the valley search
package cl_valley_pkg;

  import cl_pkg::*;

  // Count table, one word per job and sweep sense
  localparam int unsigned CL_VALLEY_TABLE_DEPTH = CL_JOBS * CL_SWEEP_SENSES_MAX;
  localparam int unsigned CL_VALLEY_TABLE_ADDR_BITS = $clog2(CL_VALLEY_TABLE_DEPTH);

  typedef logic [CL_VALLEY_TABLE_ADDR_BITS-1:0] cl_valley_addr_t;

  typedef struct packed {
    cl_gen_t   gen;
    cl_count_t ones;
  } cl_valley_entry_t;

  // Valley search arithmetic
  localparam int unsigned CL_VALLEY_BINS = CL_SWEEP_POSITIONS - 1;
  localparam int unsigned CL_VALLEY_BIN_BITS = $clog2(CL_VALLEY_BINS);
  localparam int unsigned CL_VALLEY_LEVEL_BITS = $clog2(CL_PAGE_LEVELS_MAX);
  localparam int unsigned CL_VALLEY_POSITION_BITS = $clog2(CL_SWEEP_POSITIONS);
  localparam int unsigned CL_VALLEY_SMOOTH_BITS = CL_ZERO_COUNT_BITS + 2;
  localparam int unsigned CL_VALLEY_SWEEP_BITS = 8;
  localparam int unsigned CL_VALLEY_READ_LEVEL_BITS = $clog2(CL_LEVELS);
  // Offset sums before saturation, the center plus at most 3 steps of 255
  localparam int unsigned CL_VALLEY_SUM_BITS = 11;

  typedef logic [CL_VALLEY_BIN_BITS-1:0] cl_valley_bin_t;
  typedef logic [CL_VALLEY_READ_LEVEL_BITS-1:0] cl_valley_read_level_t;
  typedef logic [CL_VALLEY_LEVEL_BITS-1:0] cl_valley_level_t;
  typedef logic [CL_VALLEY_POSITION_BITS-1:0] cl_valley_position_t;
  typedef logic [CL_VALLEY_SMOOTH_BITS-1:0] cl_valley_smooth_t;
  typedef logic [CL_VALLEY_SWEEP_BITS-1:0] cl_valley_sweep_t;
  typedef logic signed [CL_VALLEY_SUM_BITS-1:0] cl_valley_sum_t;

  // Cycles from an accepted request to its response when the response is
  // not held back
  localparam int unsigned CL_VALLEY_SEARCH_LATENCY = 27;

  // Searches accepted and not yet answered
  localparam int unsigned CL_VALLEY_SEARCHES = 2;

endpackage
