// =============================================================================
// pbr_book_pkg.sv : order book records
// =============================================================================

package pbr_book_pkg;

  import pbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned BOOK_WAY_W = idx_w(BOOK_WAYS);
  localparam int unsigned CAM_DEPTH = 8;
  localparam int unsigned CAM_W = idx_w(CAM_DEPTH);
  localparam int unsigned LIVE_W = ORDER_IDX_W + 1;

  // ---------------------------------------------------------------------------
  // Index
  // ---------------------------------------------------------------------------
  // Port and client order ID, as the walker's probe results carry them
  typedef probe_key_t order_key_t;

  typedef struct packed {
    logic                   valid;
    order_key_t             key;
    logic [ORDER_IDX_W-1:0] slot;
  } index_way_t;

  // Where an order sits in the index
  typedef struct packed {
    logic                  in_cam;
    logic                  bank;
    logic [BOOK_WAY_W-1:0] way;
    logic [CAM_W-1:0]      cam_entry;
  } book_location_t;

  // ---------------------------------------------------------------------------
  // Order array entry
  // ---------------------------------------------------------------------------
  // The current version keeps its open quantity rather than its total, so
  // that the notional multiplies start straight from the array. The current
  // total is open plus filled, exact while the order is live. pending_larger
  // holds whether the pending version reserves at least as much as the
  // current one, so that a report picks its release without a compare of
  // two products. Firm and trader are the levels that the new order was
  // reserved at, and every later op of the order releases there.
  typedef struct packed {
    logic [SESSION_W-1:0]  session;
    logic [ACCOUNT_W-1:0]  account;
    logic [FIRM_W-1:0]     firm;
    logic [TRADER_W-1:0]   trader;
    logic [KEY_W-1:0]      sym_key;
    side_e                 side;
    logic [PAIR_BKT_W-1:0] pair0;
    logic [PAIR_BKT_W-1:0] pair1;
    logic [PRICE_W-1:0]    price;
    logic [QTY_W-1:0]      open;
    logic [QTY_W-1:0]      filled;
    logic [PRICE_W-1:0]    pending_price;
    logic [QTY_W-1:0]      pending_total;
    logic [QTY_W-1:0]      pending_open;
    logic                  pending_larger;
    logic                  replace_pending;
    logic                  cancel_pending;
  } book_entry_t;

  // Self-trade level of each live version. The order array stores it beside
  // the entry only when the level table is built, so the word keeps its
  // width without it.
  typedef struct packed {
    logic [LEVEL_W-1:0] current_level;
    logic [LEVEL_W-1:0] pending_level;
  } book_levels_t;

  localparam int unsigned ENTRY_W = $bits(book_entry_t);
  localparam int unsigned LEVELS_W = STP_EN ? $bits(book_levels_t) : 0;
  localparam int unsigned ORDER_WORD_W = ENTRY_W + LEVELS_W;

  // Liveness and place of one order as an op sees it
  typedef struct packed {
    logic live;
    logic replace_pending;
    logic cancel_pending;
  } order_flags_t;

  typedef struct packed {
    order_flags_t           flags;
    book_location_t         location;
    logic [ORDER_IDX_W-1:0] slot;
  } book_status_t;

  // One index way write, at write-back
  typedef struct packed {
    logic                  valid;
    logic                  bank;
    logic [BOOK_BKT_W-1:0] bucket;
    logic [BOOK_WAY_W-1:0] way;
    logic                  set;
  } index_write_t;

endpackage
