// ============================================================================
// dmsn_ingress_pkg.sv : ingress beat record and packet length
// ============================================================================

package dmsn_ingress_pkg;

  import dmsn_pkg::*;

  localparam int FULL_BEATS = LARGEST_PACKET / BEAT_BYTES;
  localparam int BEATS_BITS = $clog2(FULL_BEATS + 1);

  // Policing taken at the packet's first beat, with the rate until the refill
  typedef struct packed {
    police_mode_e  mode;
    group_t        group;
    police_burst_t burst;
    police_rate_t  rate;
  } packet_police_t;

  // Beat record between stages
  typedef struct packed {
    logic                       first;
    logic                       last;
    logic                       released;
    beat_data_t                 data;
    pos_t                       offset;
    logic [BEAT_COUNT_BITS-1:0] count;
    length_t                    length;
    logic                       cut;
    logic                       opens_line;
    logic [1:0]                 lines_used;
    filter_map_t                map;
    logic [BEAT_INDEX_BITS-1:0] beat_index;
    gen_t                       generation;
    logic                       first_match_mode;
    packet_police_t             police;
    tuser_in_t                  user;
  } stage_beat_t;

endpackage
