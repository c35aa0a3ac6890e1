// ============================================================================
// dmsn_command_pkg.sv : command engine descriptor types
// ============================================================================

package dmsn_command_pkg;

  import dmsn_pkg::*;

  localparam int PREFETCH_DEPTH = 8;
  localparam int KEY_BYTES = MAX_CLASS_LENGTH;
  localparam int EXTENSION_BITS = $clog2(EXTENSION_ROWS);

  // Descriptor byte offsets
  localparam int FIELD_OPCODE = 0;
  localparam int FIELD_FLAGS = 1;
  localparam int FIELD_CLASS = 2;
  localparam int FIELD_RECORD = 4;
  localparam int FIELD_ROW = 6;
  localparam int FIELD_HEAD = 8;
  localparam int FIELD_GENERATION = 16;

  // Flag bits
  localparam int FLAG_COMMIT = 0;
  localparam int FLAG_NOCASE = 1;
  localparam int FLAG_NEW_ROW = 2;
  localparam int FLAG_ROW_UNLINK = 3;
  localparam int FLAG_FAMILY = 4;
  localparam logic [7:0] FLAGS_KNOWN = 8'h1f;

  localparam logic [15:0] ROW_NONE = 16'hffff;

  // Fields as fetched, before hashing
  typedef struct packed {
    logic        read_error;
    logic [7:0]  opcode;
    logic [7:0]  flags;
    logic [7:0]  class_index;
    record_t     record;
    logic [15:0] row;
    logic [15:0] head;
    gen_t        generation;
  } descriptor_fields_t;

  // Prefetch buffer entry, with the filter hashes of both key banks
  typedef struct packed {
    descriptor_fields_t               fields;
    hash_t [FAMILIES-1:0][HASHES-1:0] filter_index;
    bucket_t                          bucket;
    fp_t                              fp_folded;
    fp_t                              fp_exact;
    row_t                             row_index;
    row_t                             head_index;
  } descriptor_t;

endpackage
