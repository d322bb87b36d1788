// =============================================================================
// pbr_tb_regs_pkg.sv : register offsets and field codes
// =============================================================================

package pbr_tb_regs_pkg;

  typedef logic [15:0] reg_addr_t;

  // ---------------------------------------------------------------------------
  // Identification and status
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_ID = 16'h0000;
  localparam reg_addr_t REG_VERSION = 16'h0004;
  localparam reg_addr_t REG_BUILD0 = 16'h0008;
  localparam reg_addr_t REG_BUILD1 = 16'h000C;
  localparam reg_addr_t REG_N_SYMBOLS = 16'h0010;
  localparam reg_addr_t REG_N_ACCOUNTS = 16'h0014;
  localparam reg_addr_t REG_N_ORDERS = 16'h0018;
  localparam reg_addr_t REG_N_PAIRS = 16'h001C;
  localparam reg_addr_t REG_STATUS = 16'h0020;

  localparam logic [31:0] ID_VALUE = 32'h5042_5452;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0004;

  // ---------------------------------------------------------------------------
  // Kill
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_KILL = 16'h0024;
  localparam reg_addr_t REG_SESSION_KILL = 16'h0028;
  localparam reg_addr_t REG_ACCOUNT_KILL = 16'h002C;
  localparam reg_addr_t REG_FIRM_KILL = 16'h0030;
  localparam reg_addr_t REG_TRADER_KILL = 16'h0034;
  localparam reg_addr_t REG_CANCEL_ON_KILL = 16'h0038;

  // STATUS bits
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_KILL_PIN = 1;
  localparam int unsigned STATUS_GLOBAL_KILL = 2;
  localparam int unsigned STATUS_WALK_ACTIVE = 3;
  localparam int unsigned STATUS_PASS_WAITING = 4;

  // CANCEL_ON_KILL enables, one per kind of kill
  localparam int unsigned CANCEL_ENABLE_GLOBAL = 0;
  localparam int unsigned CANCEL_ENABLE_SESSION = 1;
  localparam int unsigned CANCEL_ENABLE_ACCOUNT = 2;
  localparam int unsigned CANCEL_ENABLE_FIRM = 3;
  localparam int unsigned CANCEL_ENABLE_TRADER = 4;
  localparam int unsigned CANCEL_ENABLES = 5;

  // ---------------------------------------------------------------------------
  // Shadow words and table commit
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_SHADOW0 = 16'h0040;
  localparam int unsigned SHADOW_WORDS = 16;
  localparam reg_addr_t REG_COMMIT = 16'h0080;

  localparam int unsigned TABLE_ACCOUNT_ORDER = 'h1;
  localparam int unsigned TABLE_ACCOUNT_RISK = 'h2;
  localparam int unsigned TABLE_ACCOUNT_THROTTLE = 'h3;
  localparam int unsigned TABLE_SESSION_THROTTLE = 'h4;
  localparam int unsigned TABLE_SYMBOL_ATTR = 'h5;
  localparam int unsigned TABLE_TICK_CLASS = 'h6;
  localparam int unsigned TABLE_LOT_CLASS = 'h7;
  localparam int unsigned TABLE_STALE_LIMIT = 'h8;
  localparam int unsigned TABLE_REF_INVALIDATE = 'h9;
  // Table ID 0xA is undefined, and a COMMIT naming it is refused
  localparam int unsigned TABLE_UNDEFINED = 'hA;
  localparam int unsigned TABLE_TRADER_RISK = 'hC;
  localparam int unsigned TABLE_FIRM_RISK = 'hD;

  // Firm field of an ACCOUNT_RISK entry
  localparam int unsigned ACCOUNT_FIRM_WORD = 8;

  // ---------------------------------------------------------------------------
  // Symbol commands
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_SYM_CMD = 16'h0090;
  localparam reg_addr_t REG_SYM_STATUS = 16'h0094;

  localparam logic [1:0] SYM_INSERT = 2'd0;
  localparam logic [1:0] SYM_DELETE = 2'd1;
  localparam logic [1:0] SYM_SET_CLASS = 2'd2;

  localparam logic [2:0] SYM_IDLE = 3'd0;
  localparam logic [2:0] SYM_BUSY = 3'd1;
  localparam logic [2:0] SYM_DONE = 3'd2;
  localparam logic [2:0] SYM_DUPLICATE = 3'd3;
  localparam logic [2:0] SYM_NOT_FOUND = 3'd4;
  localparam logic [2:0] SYM_FULL = 3'd5;
  localparam logic [2:0] SYM_BAD_INDEX = 3'd6;

  // ---------------------------------------------------------------------------
  // Control ops on committed state
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_CTL_OP = 16'h00A0;
  localparam reg_addr_t REG_CTL_STATUS = 16'h00A4;
  localparam reg_addr_t REG_CTL_RESULT0 = 16'h00C0;

  localparam logic [2:0] CTL_OP_READ_ACCOUNT = 3'd1;
  localparam logic [2:0] CTL_OP_READ_PAIR = 3'd2;
  localparam logic [2:0] CTL_OP_LOAD_POSITION = 3'd3;
  localparam logic [2:0] CTL_OP_READ_ORDER = 3'd4;
  localparam logic [2:0] CTL_OP_READ_THROTTLE = 3'd5;
  localparam logic [2:0] CTL_OP_READ_TRADER = 3'd6;
  localparam logic [2:0] CTL_OP_READ_FIRM = 3'd7;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  localparam reg_addr_t REG_PORT_APPROVALS = 16'h0100;
  localparam reg_addr_t REG_PORT_REJECTS = 16'h0104;
  localparam int unsigned PORT_STRIDE = 8;
  localparam reg_addr_t REG_REASON_REJECTS = 16'h0200;
  localparam reg_addr_t REG_RPT_APPLIED = 16'h0280;
  localparam reg_addr_t REG_RPT_UNMATCHED = 16'h0284;
  localparam reg_addr_t REG_RPT_OVERFILL = 16'h0288;
  localparam reg_addr_t REG_RPT_MALFORMED = 16'h028C;
  localparam reg_addr_t REG_REF_DROPPED = 16'h0290;
  localparam reg_addr_t REG_GEN_CANCELS = 16'h0294;

  // ---------------------------------------------------------------------------
  // Execution report types and outcomes
  // ---------------------------------------------------------------------------
  localparam int unsigned REPORT_ACK_NEW = 1;
  localparam int unsigned REPORT_ACK_REPLACE = 2;
  localparam int unsigned REPORT_FILL = 3;
  localparam int unsigned REPORT_REJECT_NEW = 4;
  localparam int unsigned REPORT_REJECT_REPLACE = 5;
  localparam int unsigned REPORT_REJECT_CANCEL = 6;
  localparam int unsigned REPORT_CANCEL_CONFIRM = 7;

  localparam int unsigned REPORT_OUTCOME_APPLIED = 0;
  localparam int unsigned REPORT_OUTCOME_UNMATCHED = 1;
  localparam int unsigned REPORT_OUTCOME_OVERFILL = 2;
  localparam int unsigned REPORT_OUTCOME_MALFORMED = 3;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  localparam logic [1:0] AXI_OKAY = 2'd0;
  localparam logic [1:0] AXI_SLVERR = 2'd2;

endpackage
