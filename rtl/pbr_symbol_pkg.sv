// =============================================================================
// pbr_symbol_pkg.sv : symbol resolver entry formats and limits
// =============================================================================

package pbr_symbol_pkg;

  import pbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_KICKS = 15;
  localparam int unsigned PATH_LEN = MAX_KICKS + 1;
  localparam int unsigned KICK_W = $clog2(PATH_LEN);
  localparam int unsigned STASH_POSITION_W = $clog2(STASH_DEPTH);

  // ---------------------------------------------------------------------------
  // Way slot and stash entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    logic [KEY_W-1:0]     key;
    logic [SYM_IDX_W-1:0] sym_idx;
    logic [CLASS_W-1:0]   tick_class;
    logic [CLASS_W-1:0]   lot_class;
  } sym_entry_t;

  // ---------------------------------------------------------------------------
  // Inserter directory: owner by slot, key by symbol index
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    logic [SYM_IDX_W-1:0] sym_idx;
  } sym_owner_t;

  typedef struct packed {
    logic               valid;
    logic [KEY_W-1:0]   key;
    logic [CLASS_W-1:0] tick_class;
    logic [CLASS_W-1:0] lot_class;
  } sym_directory_t;

endpackage
