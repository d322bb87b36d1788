// =============================================================================
// pbr_pair_pkg.sv : pair table records
// =============================================================================

package pbr_pair_pkg;

  import pbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  localparam int unsigned WIDE_W = POS_W + 2;
  localparam int unsigned BANKS = 2;

  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef struct packed {
    logic                    valid;
    logic [ACCOUNT_W-1:0]    account;
    logic [KEY_W-1:0]        sym_key;
    logic signed [POS_W-1:0] position;
    logic [POS_W-1:0]        open_buys;
    logic [POS_W-1:0]        open_sells;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // One op's view of its pair after forwarding
  typedef struct packed {
    logic                            hit;
    logic                            bank;
    logic [1:0]                      way;
    logic signed [POS_W-1:0]         position;
    logic [POS_W-1:0]                open_buys;
    logic [POS_W-1:0]                open_sells;
    wide_t                           worst_long;
    wide_t                           worst_short;
    logic [BANKS-1:0][PAIR_WAYS-1:0] free;
  } view_t;

  typedef struct packed {
    logic                  we;
    logic                  bank;
    logic [1:0]            way;
    logic [PAIR_BKT_W-1:0] bucket;
    entry_t                entry;
    wide_t                 worst_long;
    wide_t                 worst_short;
  } write_t;

  // ---------------------------------------------------------------------------
  // Self-trade levels
  // ---------------------------------------------------------------------------
  // A build without the levels keeps one level in the types, which it never
  // instantiates
  localparam int unsigned LEVELS = STP_EN ? STP_LEVELS : 1;

  typedef struct packed {
    logic [PRICE_W-1:0]       price;
    logic [LEVEL_COUNT_W-1:0] count;
  } level_t;

  typedef level_t [LEVELS-1:0] side_levels_t;

  // One pair slot's record, buy side in index 0
  typedef side_levels_t [1:0] levels_t;

  localparam int unsigned LEVELS_W = $bits(levels_t);

  // One more version at a level of its side, which takes the price when the
  // add sets it
  function automatic levels_t add_version(input levels_t record, input logic sell,
                                          input logic [LEVEL_W-1:0] level, input logic set_price,
                                          input logic [PRICE_W-1:0] price);
    levels_t result;
    result = record;
    for (int i = 0; i < LEVELS; i++) begin
      if (level == LEVEL_W'(i)) begin
        result[sell][i].count = record[sell][i].count + 1'b1;
        if (set_price) result[sell][i].price = price;
      end
    end
    return result;
  endfunction

endpackage
