// =============================================================================
// pbr_pkg.sv : build parameters, formats and shared records
// =============================================================================

`ifndef PBR_N_PORTS
`define PBR_N_PORTS 8
`endif
`ifndef PBR_N_SESSIONS
`define PBR_N_SESSIONS 4
`endif
`ifndef PBR_N_SYMBOLS
`define PBR_N_SYMBOLS 16384
`endif
`ifndef PBR_N_ACCOUNTS
`define PBR_N_ACCOUNTS 1024
`endif
`ifndef PBR_N_ORDERS
`define PBR_N_ORDERS 16384
`endif
`ifndef PBR_N_PAIRS
`define PBR_N_PAIRS 32768
`endif
`ifndef PBR_PRICE_W
`define PBR_PRICE_W 64
`endif
`ifndef PBR_QTY_W
`define PBR_QTY_W 32
`endif
`ifndef PBR_THROTTLE_EN
`define PBR_THROTTLE_EN 1
`endif
`ifndef PBR_PAIR_LIMIT_EN
`define PBR_PAIR_LIMIT_EN 1
`endif
`ifndef PBR_AUDIT_EN
`define PBR_AUDIT_EN 1
`endif
`ifndef PBR_STP_LEVELS
`define PBR_STP_LEVELS 4
`endif
`ifndef PBR_N_FIRMS
`define PBR_N_FIRMS 16
`endif
`ifndef PBR_N_TRADERS
`define PBR_N_TRADERS 1024
`endif

package pbr_pkg;

  import pbr_hash_pkg::*;

  // ---------------------------------------------------------------------------
  // Build parameters
  // ---------------------------------------------------------------------------
  parameter int unsigned N_PORTS       = `PBR_N_PORTS;
  parameter int unsigned N_SESSIONS    = `PBR_N_SESSIONS;
  parameter int unsigned N_SYMBOLS     = `PBR_N_SYMBOLS;
  parameter int unsigned N_ACCOUNTS    = `PBR_N_ACCOUNTS;
  parameter int unsigned N_ORDERS      = `PBR_N_ORDERS;
  parameter int unsigned N_PAIRS       = `PBR_N_PAIRS;
  parameter int unsigned PRICE_W       = `PBR_PRICE_W;
  parameter int unsigned QTY_W         = `PBR_QTY_W;
  parameter bit          THROTTLE_EN   = `PBR_THROTTLE_EN;
  parameter bit          PAIR_LIMIT_EN = `PBR_PAIR_LIMIT_EN;
  parameter bit          AUDIT_EN      = `PBR_AUDIT_EN;
  parameter int unsigned STP_LEVELS    = `PBR_STP_LEVELS;
  parameter int unsigned N_FIRMS       = `PBR_N_FIRMS;
  parameter int unsigned N_TRADERS     = `PBR_N_TRADERS;

  // ---------------------------------------------------------------------------
  // Derived widths
  // ---------------------------------------------------------------------------
  function automatic int unsigned idx_w(int unsigned n);
    return (n > 1) ? $clog2(n) : 1;
  endfunction

  localparam int unsigned PORT_W        = idx_w(N_PORTS);
  localparam int unsigned SESSION_W     = idx_w(N_SESSIONS);
  localparam int unsigned ACCOUNT_W     = idx_w(N_ACCOUNTS);
  localparam int unsigned FIRM_W        = idx_w(N_FIRMS);
  localparam int unsigned TRADER_W      = idx_w(N_TRADERS);
  localparam int unsigned SYM_IDX_W     = idx_w(N_SYMBOLS);
  localparam int unsigned ORDER_IDX_W   = idx_w(N_ORDERS);
  localparam int unsigned NOTIONAL_W    = PRICE_W + QTY_W;
  localparam int unsigned POS_W         = QTY_W + 16;
  localparam bit          STP_EN        = STP_LEVELS > 0;
  localparam int unsigned LEVEL_W       = idx_w(STP_LEVELS);
  localparam int unsigned LEVEL_COUNT_W = ORDER_IDX_W + 2;
  localparam int unsigned SEQ_W         = 32;
  localparam int unsigned TIME_W        = 64;
  localparam int unsigned KEY_W         = 64;
  localparam int unsigned COID_W        = 32;
  localparam int unsigned CLASS_W       = 4;
  localparam int unsigned BPS_W         = 16;

  // Book index: two banks of 4-way buckets, N_ORDERS / 2 buckets per bank
  localparam int unsigned BOOK_WAYS     = 4;
  localparam int unsigned BOOK_BUCKETS  = N_ORDERS / 2;
  localparam int unsigned BOOK_BKT_W    = idx_w(BOOK_BUCKETS);

  // Pair table: two banks of 4-way buckets, N_PAIRS / 4 buckets per bank
  localparam int unsigned PAIR_WAYS     = 4;
  localparam int unsigned PAIR_BUCKETS  = N_PAIRS / 4;
  localparam int unsigned PAIR_BKT_W    = idx_w(PAIR_BUCKETS);

  // Cuckoo hash: two ways of N_SYMBOLS slots, 16-entry stash
  localparam int unsigned SYM_WAY_W     = SYM_IDX_W;
  localparam int unsigned STASH_DEPTH   = 16;

  // Init sweep covers the deepest table of every unit
  function automatic int unsigned max4(int unsigned a, int unsigned b, int unsigned c,
                                       int unsigned d);
    int unsigned m;
    m = a;
    if (b > m) m = b;
    if (c > m) m = c;
    if (d > m) m = d;
    return m;
  endfunction

  localparam int unsigned SWEEP_DEPTH   = max4(N_SYMBOLS, N_ORDERS, PAIR_BUCKETS,
                                               (N_TRADERS > N_ACCOUNTS) ? N_TRADERS : N_ACCOUNTS);
  localparam int unsigned SWEEP_W       = idx_w(SWEEP_DEPTH);

  // Buffers counted by the sequencer's credits
  localparam int unsigned RESP_DEPTH    = 8;
  localparam int unsigned AUDIT_DEPTH   = 16;
  localparam int unsigned PAYLOAD_BEATS = 64;

  // ---------------------------------------------------------------------------
  // Decision pipeline stages, counted from c0 (last ingress beat accepted)
  // ---------------------------------------------------------------------------
  localparam int unsigned STAGE_ISSUE   = 2;  // op valid on the issue channel
  localparam int unsigned STAGE_SYMBOL  = 4;  // resolver result valid
  localparam int unsigned STAGE_STATIC  = 8;  // static result valid, commit cycle
  localparam int unsigned STAGE_VERDICT = 9;  // verdict valid
  localparam int unsigned STAGE_OUTPUT  = 10; // first response or egress beat

  // ---------------------------------------------------------------------------
  // Stream widths
  // ---------------------------------------------------------------------------
  localparam int unsigned AXIS_W        = 64;
  localparam int unsigned AXIS_KEEP_W   = AXIS_W / 8;
  localparam int unsigned TID_W         = 4;
  localparam int unsigned REF_W         = 128;
  localparam int unsigned RPT_W         = 128;

  // Reference record kinds and quote fields
  localparam int unsigned REF_KIND_LSB     = 48;
  localparam int unsigned REF_KIND_W       = 4;
  localparam int unsigned REF_RESTRICT_BIT = 56;
  localparam logic [REF_KIND_W-1:0] REF_KIND_LAST_SALE = 4'd0;
  localparam logic [REF_KIND_W-1:0] REF_KIND_QUOTE     = 4'd1;
  localparam int unsigned AUDIT_W       = 512;
  localparam int unsigned AXIL_ADDR_W   = 16;
  localparam int unsigned AXIL_DATA_W   = 32;

  // ---------------------------------------------------------------------------
  // Order message format (64-bit beats, byte 0 in bits 7:0)
  // ---------------------------------------------------------------------------
  localparam logic [7:0] MSG_NEW        = 8'h01;
  localparam logic [7:0] MSG_CANCEL     = 8'h02;
  localparam logic [7:0] MSG_REPLACE    = 8'h03;

  localparam int unsigned BEATS_LONG    = 8;
  localparam int unsigned BEATS_SHORT   = 4;

  // Beat 0
  localparam int unsigned B0_TYPE_LSB    = 0;
  localparam int unsigned B0_SESSION_LSB = 8;
  localparam int unsigned B0_SIDE_LSB    = 16;
  localparam int unsigned B0_FLAGS_LSB   = 24;
  localparam int unsigned B0_ACCOUNT_LSB = 32;
  localparam int unsigned RAW_ACCOUNT_W  = 16;
  localparam int unsigned B0_TRADER_LSB  = 48;
  localparam int unsigned RAW_TRADER_W   = 16;
  // Beat 1 is the symbol key, beat 2 holds client order ID and quantity
  localparam int unsigned B2_COID_LSB    = 0;
  localparam int unsigned B2_QTY_LSB     = 32;
  localparam int unsigned RAW_QTY_W      = 32;
  // Beat 3 is the price, signed 64-bit fixed point

  localparam logic [7:0] SIDE_BUY       = 8'd0;
  localparam logic [7:0] SIDE_SELL      = 8'd1;
  localparam logic [7:0] SIDE_SHORT     = 8'd2;
  localparam int unsigned FLAG_LOCATE   = 0;
  localparam int unsigned FLAG_SHORT_EXEMPT = 1;
  localparam int unsigned FLAG_GENERATED = 7;

  typedef enum logic [1:0] {
    SIDE_E_BUY   = 2'd0,
    SIDE_E_SELL  = 2'd1,
    SIDE_E_SHORT = 2'd2
  } side_e;

  // ---------------------------------------------------------------------------
  // Check bits, lowest index is the highest priority
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
    CHK_MALFORMED      = 5'd0,
    CHK_BAD_SESSION    = 5'd1,
    CHK_BAD_ACCOUNT    = 5'd2,
    CHK_BAD_SIDE       = 5'd3,
    CHK_BAD_QUANTITY   = 5'd4,
    CHK_BAD_PRICE      = 5'd5,
    CHK_KILL_GLOBAL    = 5'd6,
    CHK_KILL_SESSION   = 5'd7,
    CHK_KILL_ACCOUNT   = 5'd8,
    CHK_UNKNOWN_SYMBOL = 5'd9,
    CHK_HALTED         = 5'd10,
    CHK_RESTRICTED     = 5'd11,
    CHK_SHORT_SALE     = 5'd12,
    CHK_NO_REFERENCE   = 5'd13,
    CHK_STALE          = 5'd14,
    CHK_ABOVE_BAND     = 5'd15,
    CHK_BELOW_BAND     = 5'd16,
    CHK_TICK           = 5'd17,
    CHK_LOT            = 5'd18,
    CHK_MAX_QUANTITY   = 5'd19,
    CHK_MAX_NOTIONAL   = 5'd20,
    CHK_DUPLICATE_ID   = 5'd21,
    CHK_UNKNOWN_ID     = 5'd22,
    CHK_MISMATCH       = 5'd23,
    CHK_PENDING        = 5'd24,
    CHK_BOOK_FULL      = 5'd25,
    CHK_PAIR_FULL      = 5'd26,
    CHK_CREDIT         = 5'd27,
    CHK_LONG_LIMIT     = 5'd28,
    CHK_SHORT_LIMIT    = 5'd29,
    CHK_RATE           = 5'd30,
    CHK_SELF_TRADE     = 5'd31
  } check_e;

  typedef logic [31:0] check_map_t;

  // Rate buckets behind RATE, as named in the audit record
  localparam int unsigned RATE_SESSION_MESSAGE  = 0;
  localparam int unsigned RATE_SESSION_NOTIONAL = 1;
  localparam int unsigned RATE_ACCOUNT_MESSAGE  = 2;
  localparam int unsigned RATE_ACCOUNT_NOTIONAL = 3;

  typedef logic [3:0] rate_map_t;

  // Parts of SHORT_SALE, as named in the audit record
  localparam int unsigned SHORT_LOCATE = 0;
  localparam int unsigned SHORT_AT_BID = 1;
  localparam int unsigned SHORT_NO_BID = 2;

  typedef logic [2:0] short_map_t;

  // Levels of the limit hierarchy, as named in the credit and kill details
  localparam int unsigned HIER_ACCOUNT = 0;
  localparam int unsigned HIER_FIRM    = 1;
  localparam int unsigned HIER_TRADER  = 2;

  typedef logic [2:0] hier_map_t;

  // Kinds of kill, as named in CANCEL_ON_KILL and the generated-cancel record
  localparam int unsigned KILL_KIND_GLOBAL  = 0;
  localparam int unsigned KILL_KIND_SESSION = 1;
  localparam int unsigned KILL_KIND_ACCOUNT = 2;
  localparam int unsigned KILL_KIND_FIRM    = 3;
  localparam int unsigned KILL_KIND_TRADER  = 4;
  localparam int unsigned KILL_KINDS        = 5;

  typedef logic [KILL_KINDS-1:0] kill_kind_map_t;

  // End of a generated cancel. Only GEN_SENT commits.
  typedef enum logic [2:0] {
    GEN_SENT           = 3'd0,
    GEN_NOT_LIVE       = 3'd1,
    GEN_CANCEL_PENDING = 3'd2,
    GEN_OUT_OF_SCOPE   = 3'd3,
    GEN_NO_ROOM        = 3'd4
  } gen_outcome_e;

  // Field bits gate every later check
  localparam check_map_t FIELD_MASK    = 32'h0000_003E;
  // Bits produced by the commit group
  localparam check_map_t COMMIT_MASK   = 32'hFFE0_0000;

  // ---------------------------------------------------------------------------
  // Op kinds
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    OP_NONE      = 3'd0,
    OP_NEW       = 3'd1,
    OP_CANCEL    = 3'd2,
    OP_REPLACE   = 3'd3,
    OP_MALFORMED = 3'd4,
    OP_REPORT    = 3'd5,
    OP_CONTROL   = 3'd6,
    // Walker read of one book bucket, or of the overflow CAM
    OP_PROBE     = 3'd7
  } op_kind_e;

  // Execution report types, as carried in the report record
  typedef enum logic [3:0] {
    RPT_NONE           = 4'd0,
    RPT_ACK_NEW        = 4'd1,
    RPT_ACK_REPLACE    = 4'd2,
    RPT_FILL           = 4'd3,
    RPT_REJECT_NEW     = 4'd4,
    RPT_REJECT_REPLACE = 4'd5,
    RPT_REJECT_CANCEL  = 4'd6,
    RPT_CANCEL_CONFIRM = 4'd7
  } rpt_kind_e;

  // Report outcomes
  typedef enum logic [1:0] {
    RPT_OUT_APPLIED   = 2'd0,
    RPT_OUT_UNMATCHED = 2'd1,
    RPT_OUT_OVERFILL  = 2'd2,
    RPT_OUT_MALFORMED = 2'd3
  } rpt_outcome_e;

  // Control ops on committed state
  typedef enum logic [2:0] {
    CTL_NONE          = 3'd0,
    CTL_READ_ACCOUNT  = 3'd1,
    CTL_READ_PAIR     = 3'd2,
    CTL_LOAD_POSITION = 3'd3,
    CTL_READ_ORDER    = 3'd4,
    CTL_READ_THROTTLE = 3'd5,
    CTL_READ_TRADER   = 3'd6,
    CTL_READ_FIRM     = 3'd7
  } ctl_kind_e;

  // ---------------------------------------------------------------------------
  // Table hashes
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SYM_WAY_W-1:0]  sym0;
    logic [SYM_WAY_W-1:0]  sym1;
    logic [BOOK_BKT_W-1:0] book0;
    logic [BOOK_BKT_W-1:0] book1;
    logic [PAIR_BKT_W-1:0] pair0;
    logic [PAIR_BKT_W-1:0] pair1;
  } hashes_t;

  // ---------------------------------------------------------------------------
  // Ingress request, one per frame
  // ---------------------------------------------------------------------------
  typedef struct packed {
    op_kind_e                  kind;
    logic [PORT_W-1:0]         port;
    logic [SESSION_W-1:0]      session;
    logic [ACCOUNT_W-1:0]      account;
    logic [TRADER_W-1:0]       trader;
    side_e                     side;
    logic                      locate;
    logic                      short_exempt;
    logic [KEY_W-1:0]          sym_key;
    logic [COID_W-1:0]         coid;
    logic [QTY_W-1:0]          qty;
    logic signed [PRICE_W-1:0] price;
    check_map_t                fail;
    hashes_t                   hash;
  } req_t;

  // ---------------------------------------------------------------------------
  // Execution report op, from report ingest
  // ---------------------------------------------------------------------------
  typedef struct packed {
    rpt_kind_e             rpt;
    logic                  malformed;
    logic [PORT_W-1:0]     port;
    logic [COID_W-1:0]     coid;
    logic [QTY_W-1:0]      qty;
    hashes_t               hash;
  } rpt_req_t;

  // ---------------------------------------------------------------------------
  // Control op, from control
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ctl_kind_e             ctl;
    logic [PORT_W-1:0]     port;
    logic [ACCOUNT_W-1:0]  account;
    logic [TRADER_W-1:0]   trader;
    logic [FIRM_W-1:0]     firm;
    logic [KEY_W-1:0]      sym_key;
    logic [COID_W-1:0]     coid;
    logic signed [POS_W-1:0] position;
    hashes_t               hash;
  } ctl_req_t;

  // ---------------------------------------------------------------------------
  // Mass-cancel walker: ops to the sequencer and probe results from the book
  // ---------------------------------------------------------------------------
  // Keys that one probe can return: both banks of one bucket, or the CAM
  localparam int unsigned PROBE_KEYS     = 2 * BOOK_WAYS;
  // Generated cancels held per session in the egress switch
  localparam int unsigned GEN_FIFO_DEPTH = 16;
  localparam int unsigned GEN_ROOM_W     = $clog2(GEN_FIFO_DEPTH + 1);

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [COID_W-1:0] coid;
  } probe_key_t;

  // A probe names a bucket (both banks) or the CAM. A generated cancel names
  // one order by key, with its two book buckets.
  typedef struct packed {
    logic                  probe;
    logic                  cam;
    logic [BOOK_BKT_W-1:0] bucket;
    logic [PORT_W-1:0]     port;
    logic [COID_W-1:0]     coid;
    logic [BOOK_BKT_W-1:0] book0;
    logic [BOOK_BKT_W-1:0] book1;
  } walk_req_t;

  // Valid ways of one probed bucket, bank 0 in the low half, or CAM entries
  typedef struct packed {
    logic                                  valid;
    logic [PROBE_KEYS-1:0]                 found;
    probe_key_t [PROBE_KEYS-1:0]           keys;
  } probe_result_t;

  // ---------------------------------------------------------------------------
  // Issued op, valid at c2 on the issue channel
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SEQ_W-1:0]          seq;
    op_kind_e                  kind;
    logic [TIME_W-1:0]         now;
    logic [PORT_W-1:0]         port;
    logic [SESSION_W-1:0]      session;
    logic [ACCOUNT_W-1:0]      account;
    // Message trader of a new order, or the argument of a control read
    logic [TRADER_W-1:0]       trader;
    // Argument of a firm read only
    logic [FIRM_W-1:0]         firm;
    side_e                     side;
    logic                      locate;
    logic                      short_exempt;
    logic [KEY_W-1:0]          sym_key;
    logic [COID_W-1:0]         coid;
    logic [QTY_W-1:0]          qty;
    logic signed [PRICE_W-1:0] price;
    check_map_t                fail;
    hashes_t                   hash;
    rpt_kind_e                 rpt;
    ctl_kind_e                 ctl;
    logic signed [POS_W-1:0]   position;
    // Cancel built by the walker (kind OP_CANCEL), and the CAM probe
    logic                      generated;
    logic                      probe_cam;
  } op_t;

  // ---------------------------------------------------------------------------
  // Resolver result, valid at c4
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SEQ_W-1:0]     seq;
    logic                 hit;
    logic [SYM_IDX_W-1:0] sym_idx;
    logic [CLASS_W-1:0]   tick_class;
    logic [CLASS_W-1:0]   lot_class;
  } sym_res_t;

  // ---------------------------------------------------------------------------
  // Quote table word, one per symbol index
  // ---------------------------------------------------------------------------
  // A cleared word has seen = 0, which the price test takes as restricted
  // with no usable bid.
  typedef struct packed {
    logic               seen;
    logic               restricted;
    logic               bid_valid;
    logic [PRICE_W-1:0] bid;
    logic [TIME_W-1:0]  written;
  } quote_t;

  // ---------------------------------------------------------------------------
  // Static result, valid at c8
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SEQ_W-1:0]      seq;
    check_map_t            fail;
    short_map_t            short_fail;
    logic [NOTIONAL_W-1:0] notional;
    logic [SYM_IDX_W-1:0]  sym_idx;
  } static_res_t;

  // ---------------------------------------------------------------------------
  // Verdict, valid at c9
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SEQ_W-1:0]          seq;
    op_kind_e                  kind;
    logic [TIME_W-1:0]         now;
    logic                      approve;
    check_map_t                fail;
    rate_map_t                 rate_fail;
    short_map_t                short_fail;
    hier_map_t                 credit_fail;
    hier_map_t                 kill_fail;
    logic [PORT_W-1:0]         port;
    logic [SESSION_W-1:0]      session;
    logic [ACCOUNT_W-1:0]      account;
    logic [FIRM_W-1:0]         firm;
    logic [TRADER_W-1:0]       trader;
    side_e                     side;
    logic [KEY_W-1:0]          sym_key;
    logic [COID_W-1:0]         coid;
    logic [QTY_W-1:0]          qty;
    logic signed [PRICE_W-1:0] price;
    logic [NOTIONAL_W-1:0]     notional;
    rpt_kind_e                 rpt;
    rpt_outcome_e              rpt_outcome;
    logic [NOTIONAL_W-1:0]     released;
    ctl_kind_e                 ctl;
    logic                      ctl_ok;
    logic [3:0][63:0]          ctl_data;
    // Generated cancel: kill kinds that matched and how it ended
    logic                      generated;
    kill_kind_map_t            cancel_scope;
    gen_outcome_e              gen_outcome;
  } verdict_t;

  // ---------------------------------------------------------------------------
  // Commit group stage bus: order book to exposure and throttles
  // ---------------------------------------------------------------------------
  // Account and pair of the op, valid at c4 (from the order record for reports)
  typedef struct packed {
    logic [SEQ_W-1:0]      seq;
    logic                  active;
    logic [ACCOUNT_W-1:0]  account;
    // Recorded firm and trader of the order (not defined for a new order)
    logic [FIRM_W-1:0]     firm;
    logic [TRADER_W-1:0]   trader;
    logic [SESSION_W-1:0]  session;
    logic [KEY_W-1:0]      sym_key;
    logic [PAIR_BKT_W-1:0] pair0;
    logic [PAIR_BKT_W-1:0] pair1;
    side_e                 side;
  } cg_key_t;

  // Level change of the op for self-trade prevention, valid at c7. The add
  // takes effect only under the commit, the removals always.
  typedef struct packed {
    logic                  add;
    logic                  sell;
    logic [PRICE_W-1:0]    price;
    logic                  remove_current;
    logic                  remove_pending;
    logic [LEVEL_W-1:0]    current_level;
    logic [LEVEL_W-1:0]    pending_level;
  } stp_change_t;

  // Reservation and release of the op, valid at c7
  typedef struct packed {
    logic [SEQ_W-1:0]          seq;
    logic                      check;
    logic                      need_pair;
    logic [NOTIONAL_W-1:0]     cost;
    logic [POS_W-1:0]          dq;
    logic                      release_valid;
    logic [NOTIONAL_W-1:0]     release_notional;
    logic [POS_W-1:0]          release_buy;
    logic [POS_W-1:0]          release_sell;
    logic signed [POS_W-1:0]   position_delta;
    rpt_outcome_e              outcome;
    stp_change_t               stp;
  } cg_cost_t;

  // ---------------------------------------------------------------------------
  // Configuration tables committed by control
  // ---------------------------------------------------------------------------
  // COMMIT names IDs 0x0 to 0xF. The IDs from 0x10 up are internal and are
  // launched by register writes only.
  typedef enum logic [4:0] {
    CFG_NONE             = 5'h00,
    CFG_ACCOUNT_ORDER    = 5'h01,
    CFG_ACCOUNT_RISK     = 5'h02,
    CFG_ACCOUNT_THROTTLE = 5'h03,
    CFG_SESSION_THROTTLE = 5'h04,
    CFG_SYMBOL_ATTR      = 5'h05,
    CFG_TICK_CLASS       = 5'h06,
    CFG_LOT_CLASS        = 5'h07,
    CFG_STALE_LIMIT      = 5'h08,
    CFG_REF_INVALIDATE   = 5'h09,
    CFG_ACCOUNT_KILL     = 5'h0A,
    // Launched by a symbol insert only, never by a COMMIT write
    CFG_SYMBOL_CLEAR     = 5'h0B,
    CFG_TRADER_RISK      = 5'h0C,
    CFG_FIRM_RISK        = 5'h0D,
    // Firm map write, launched two cycles ahead of its ACCOUNT_RISK commit
    CFG_ACCOUNT_FIRM     = 5'h10,
    CFG_FIRM_KILL        = 5'h11,
    CFG_TRADER_KILL      = 5'h12
  } cfg_table_e;

  localparam int unsigned CFG_DATA_W = 512;

  // Entry layouts inside the 512-bit shadow, word 0 in bits 31:0
  typedef struct packed {
    logic                  short_exempt;
    logic [NOTIONAL_W-1:0] max_notional;
    logic [QTY_W-1:0]      max_qty;
  } cfg_account_order_t;

  typedef struct packed {
    logic [POS_W-1:0]      short_limit;
    logic [POS_W-1:0]      long_limit;
    logic [NOTIONAL_W-1:0] credit_limit;
  } cfg_account_risk_t;

  typedef struct packed {
    logic [31:0] notional_tolerance;
    logic [5:0]  notional_shift;
    logic [31:0] message_tolerance;
    logic [31:0] message_interval;
  } cfg_throttle_t;

  typedef struct packed {
    logic halted;
    logic locate_required;
    logic restricted;
  } cfg_symbol_attr_t;

  // ---------------------------------------------------------------------------
  // Symbol commands
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SYM_CMD_INSERT    = 2'd0,
    SYM_CMD_DELETE    = 2'd1,
    SYM_CMD_SET_CLASS = 2'd2
  } sym_cmd_e;

  typedef struct packed {
    sym_cmd_e             cmd;
    logic [KEY_W-1:0]     key;
    logic [SYM_IDX_W-1:0] sym_idx;
    logic [CLASS_W-1:0]   tick_class;
    logic [CLASS_W-1:0]   lot_class;
  } sym_cmd_t;

  typedef enum logic [2:0] {
    SYM_ST_IDLE      = 3'd0,
    SYM_ST_BUSY      = 3'd1,
    SYM_ST_DONE      = 3'd2,
    SYM_ST_DUPLICATE = 3'd3,
    SYM_ST_NOT_FOUND = 3'd4,
    SYM_ST_FULL      = 3'd5,
    SYM_ST_BAD_INDEX = 3'd6
  } sym_status_e;

  // ---------------------------------------------------------------------------
  // Audit record kinds
  // ---------------------------------------------------------------------------
  typedef enum logic [7:0] {
    AUD_DECISION    = 8'h01,
    AUD_REPORT      = 8'h02,
    AUD_LIMIT_WRITE = 8'h03,
    AUD_KILL        = 8'h04,
    AUD_SYMBOL      = 8'h05,
    AUD_GEN_CANCEL  = 8'h06
  } audit_kind_e;


  // ---------------------------------------------------------------------------
  // Payload beat, ingress to egress
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [AXIS_W-1:0] data;
    logic              last;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Control event for the audit stream (limit write, kill, symbol change)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    audit_kind_e       kind;
    cfg_table_e        table_id;
    logic [31:0]       index;
    logic [SEQ_W-1:0]  seq_first;
    logic [TIME_W-1:0] now;
    logic [255:0]      data;
  } audit_evt_t;

  // ---------------------------------------------------------------------------
  // Sample stage of each configured value, counted like the cycle plan.
  // A value committed in cycle w is seen by an op issued (c1) in cycle
  // w + 2 - SAMPLE_x or later.
  // ---------------------------------------------------------------------------
  localparam int unsigned SAMPLE_KILL          = 2;
  localparam int unsigned SAMPLE_ACCOUNT_ORDER = 2;
  localparam int unsigned SAMPLE_SYMBOL_ATTR   = 4;
  localparam int unsigned SAMPLE_CLASS         = 4;
  localparam int unsigned SAMPLE_STALE         = 4;
  localparam int unsigned SAMPLE_ACCOUNT_RISK  = 4;
  localparam int unsigned SAMPLE_ACCOUNT_FIRM  = 2;
  localparam int unsigned SAMPLE_LEVEL_RISK    = 4;
  localparam int unsigned SAMPLE_LEVEL_KILL    = 4;
  localparam int unsigned SAMPLE_THROTTLE      = 4;
  localparam int unsigned SAMPLE_REFERENCE     = 4;

  // ---------------------------------------------------------------------------
  // Table hashes
  // ---------------------------------------------------------------------------
  function automatic logic [SYM_WAY_W-1:0] hash_symbol(input logic way,
                                                       input logic [KEY_W-1:0] key);
    logic [HASH_IN_W-1:0] data;
    logic [HASH_OUT_W-1:0] h;
    data = HASH_IN_W'(key);
    h = way ? h3_sym1(data) : h3_sym0(data);
    return h[SYM_WAY_W-1:0];
  endfunction

  function automatic logic [BOOK_BKT_W-1:0] hash_book(input logic way,
                                                      input logic [PORT_W-1:0] port,
                                                      input logic [COID_W-1:0] coid);
    logic [HASH_IN_W-1:0] data;
    logic [HASH_OUT_W-1:0] h;
    data = HASH_IN_W'({4'(port), coid});
    h = way ? h3_book1(data) : h3_book0(data);
    return h[BOOK_BKT_W-1:0];
  endfunction

  function automatic logic [PAIR_BKT_W-1:0] hash_pair(input logic way,
                                                      input logic [ACCOUNT_W-1:0] account,
                                                      input logic [KEY_W-1:0] key);
    logic [HASH_IN_W-1:0] data;
    logic [HASH_OUT_W-1:0] h;
    data = HASH_IN_W'({16'(account), key});
    h = way ? h3_pair1(data) : h3_pair0(data);
    return h[PAIR_BKT_W-1:0];
  endfunction

  // Reason code of a failed-check bitmap: index of the lowest set bit
  function automatic logic [4:0] reason_code(input check_map_t fail);
    logic [4:0] code;
    code = '0;
    for (int b = 31; b >= 0; b--) begin
      if (fail[b]) code = 5'(b);
    end
    return code;
  endfunction

endpackage
