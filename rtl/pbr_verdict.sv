// =============================================================================
// pbr_verdict.sv : commit group op pipeline, commit and verdict
// =============================================================================

module pbr_verdict
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ops from the issue channel at c2
    pbr_chan_if.dst issue,

    // Static result at c8
    pbr_chan_if.dst stat,

    // Verdict at c9
    pbr_chan_if.src verdict,

    // Book key at c4, with the order record of a generated cancel
    // Only the recorded fields of the order are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cg_key_t key,
    /* verilator lint_on UNUSEDSIGNAL */

    // Op in c4 for the risk units
    output logic                     key_control,
    output ctl_kind_e                key_ctl,
    output logic signed [ POS_W-1:0] key_position,
    output logic        [TIME_W-1:0] key_now,

    // Cost record at c7
    input cg_cost_t cost,

    // Book results for the op in c8
    input check_map_t             book_fail,
    input logic                   order_found,
    input logic       [3:0][63:0] order_data,

    // Exposure results for the op in c8
    input logic                         credit_fail,
    input logic        [NOTIONAL_W-1:0] reserved,
    input logic                         long_fail,
    input logic                         short_fail,
    input logic                         pair_full,
    input logic                         pair_found,
    input logic signed [     POS_W-1:0] pair_position,
    input logic        [     POS_W-1:0] pair_open_buys,
    input logic        [     POS_W-1:0] pair_open_sells,
    input logic                         load_ok,
    input logic                         self_trade_fail,

    // Throttle results for the op in c8
    input logic                        message_fail,
    input logic                        notional_fail,
    input rate_map_t                   rate_fail,
    input logic      [1:0][TIME_W-1:0] account_tat,

    // Firm and trader of the op at c5
    input logic [  FIRM_W-1:0] level_firm,
    input logic [TRADER_W-1:0] level_trader,

    // Hierarchy results for the op in c8
    input hier_map_t                  level_credit_fail,
    input hier_map_t                  level_kill_fail,
    input logic      [NOTIONAL_W-1:0] level_reserved,

    // Scope and room of a generated cancel in c8
    input kill_kind_map_t cancel_scope,
    input logic           room_pass,

    // Commit of the op in c8
    output logic commit_valid,
    output logic commit
);

  // ---------------------------------------------------------------------------
  // Check groups
  // ---------------------------------------------------------------------------
  localparam check_map_t BOOK_MASK = (32'd1 << CHK_DUPLICATE_ID) | (32'd1 << CHK_UNKNOWN_ID) |
      (32'd1 << CHK_MISMATCH) | (32'd1 << CHK_PENDING) | (32'd1 << CHK_BOOK_FULL);
  localparam check_map_t STATIC_MASK = ~COMMIT_MASK;
  localparam check_map_t CANCEL_MASK = (32'd1 << CHK_MALFORMED) | (32'd1 << CHK_BAD_SESSION) |
      (32'd1 << CHK_BAD_ACCOUNT) | (32'd1 << CHK_BAD_SIDE) | (32'd1 << CHK_UNKNOWN_ID) |
      (32'd1 << CHK_MISMATCH);
  localparam check_map_t REPLACE_MASK = ~((32'd1 << CHK_DUPLICATE_ID) | (32'd1 << CHK_BOOK_FULL) |
      (32'd1 << CHK_PAIR_FULL));
  localparam int unsigned FIRST = 3;
  localparam int unsigned LAST = 8;

  // ---------------------------------------------------------------------------
  // Op pipeline, c3 to c8
  // ---------------------------------------------------------------------------
  logic valid_q[FIRST:LAST];
  op_t  op_q   [FIRST:LAST];

  assign issue.ready = 1'b1;
  assign stat.ready  = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = FIRST; s <= LAST; s++) valid_q[s] <= 1'b0;
    end else begin
      valid_q[FIRST] <= issue.valid;
      for (int s = FIRST + 1; s <= LAST; s++) valid_q[s] <= valid_q[s-1];
    end
  end

  // A generated cancel takes the order's own fields from the book's record
  op_t op4_record;

  always_comb begin
    op4_record = op_q[4];
    if ((op_q[4].kind == OP_CANCEL) && op_q[4].generated) begin
      op4_record.session = key.session;
      op4_record.account = key.account;
      op4_record.side    = key.side;
      op4_record.sym_key = key.sym_key;
    end
  end

  always_ff @(posedge clk) begin
    op_q[FIRST] <= issue.data;
    op_q[4]     <= op_q[FIRST];
    op_q[5]     <= op4_record;
    for (int s = 6; s <= LAST; s++) op_q[s] <= op_q[s-1];
  end

  assign commit_valid = valid_q[LAST];

  // Firm and trader carried from c5
  logic [  FIRM_W-1:0] firm_q  [6:LAST];
  logic [TRADER_W-1:0] trader_q[6:LAST];

  always_ff @(posedge clk) begin
    firm_q[6]   <= level_firm;
    trader_q[6] <= level_trader;
    for (int s = 7; s <= LAST; s++) begin
      firm_q[s]   <= firm_q[s-1];
      trader_q[s] <= trader_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Op fields for the risk units at c4
  // ---------------------------------------------------------------------------
  assign key_ctl = (op_q[4].kind == OP_CONTROL) ? op_q[4].ctl : CTL_NONE;
  assign key_position = op_q[4].position;
  assign key_now = op_q[4].now;

  // The book marks only order and report ops active. Control ops that read or
  // load risk state are flagged here from this unit's own register, and the
  // risk units add the flag to the book's key, so the key crosses one border.
  assign key_control = (key_ctl == CTL_READ_ACCOUNT) | (key_ctl == CTL_READ_PAIR) |
      (key_ctl == CTL_LOAD_POSITION) | (key_ctl == CTL_READ_THROTTLE);

  // ---------------------------------------------------------------------------
  // Cost carried into the commit cycle
  // ---------------------------------------------------------------------------
  // Only the check, release and outcome fields are used after c7
  /* verilator lint_off UNUSEDSIGNAL */
  cg_cost_t cost_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    cost_q <= cost;
  end

  // ---------------------------------------------------------------------------
  // Failed-check bitmap and commit at c8
  // ---------------------------------------------------------------------------
  // Hashes and the ingress bitmap end with the book and static checks
  /* verilator lint_off UNUSEDSIGNAL */
  op_t          op;
  /* verilator lint_on UNUSEDSIGNAL */
  check_map_t   raw;
  check_map_t   bitmap;
  logic         order_kind;
  logic         generated;
  logic         gen_pass;
  gen_outcome_e gen_outcome;
  logic         level_known;
  hier_map_t    credit_levels;
  hier_map_t    kill_levels;

  assign op = op_q[LAST];
  assign generated = (op.kind == OP_CANCEL) & op.generated;

  // A replace or cancel of an unknown order has no recorded firm or trader
  assign level_known = (op.kind == OP_NEW) |
      (((op.kind == OP_REPLACE) | (op.kind == OP_CANCEL)) & ~book_fail[CHK_UNKNOWN_ID]);

  always_comb begin
    credit_levels               = level_credit_fail;
    credit_levels[HIER_ACCOUNT] = credit_fail;
    credit_levels               = credit_levels & {$bits(hier_map_t) {cost_q.check}};
    kill_levels                 = level_kill_fail & {$bits(hier_map_t) {level_known}};
    kill_levels[HIER_ACCOUNT]   = stat.data.fail[CHK_KILL_ACCOUNT];
  end

  always_comb begin
    raw = (stat.data.fail & STATIC_MASK) | (book_fail & BOOK_MASK);
    raw[CHK_KILL_ACCOUNT] = kill_levels != '0;
    raw[CHK_CREDIT] = credit_levels != '0;
    if (PAIR_LIMIT_EN) begin
      raw[CHK_PAIR_FULL]   = pair_full;
      raw[CHK_LONG_LIMIT]  = cost_q.check & long_fail;
      raw[CHK_SHORT_LIMIT] = cost_q.check & short_fail;
    end
    if (STP_EN) begin
      raw[CHK_SELF_TRADE] = cost_q.check & self_trade_fail;
    end
    if (THROTTLE_EN) begin
      raw[CHK_RATE] = cost_q.check & (message_fail | notional_fail);
    end

    case (op.kind)
      OP_NEW:       bitmap = raw;
      OP_REPLACE:   bitmap = raw & REPLACE_MASK;
      OP_CANCEL:    bitmap = generated ? '0 : raw & CANCEL_MASK;
      OP_MALFORMED: bitmap = 32'h1;
      default:      bitmap = '0;
    endcase

    // Gating by malformed frame and field checks
    if (bitmap[CHK_MALFORMED]) bitmap = 32'h1;
    else if ((bitmap & FIELD_MASK) != '0) bitmap = bitmap & FIELD_MASK;
  end

  assign order_kind = (op.kind == OP_NEW) | (op.kind == OP_REPLACE) | (op.kind == OP_CANCEL);

  // ---------------------------------------------------------------------------
  // Generated cancel outcome
  // ---------------------------------------------------------------------------
  // Only the book's live and pending bits, the scope and the room decide.
  // Every other check, limit and kill bit is left out.
  always_comb begin
    if (book_fail[CHK_UNKNOWN_ID]) gen_outcome = GEN_NOT_LIVE;
    else if (book_fail[CHK_PENDING]) gen_outcome = GEN_CANCEL_PENDING;
    else if (cancel_scope == '0) gen_outcome = GEN_OUT_OF_SCOPE;
    else if (!room_pass) gen_outcome = GEN_NO_ROOM;
    else gen_outcome = GEN_SENT;
  end

  // Early terms, so the select joins the commit tree as one more input
  assign gen_pass = ~generated | (gen_outcome == GEN_SENT);

  always_comb begin
    if (order_kind) commit = (bitmap == '0) & gen_pass;
    else commit = (op.kind == OP_REPORT) | (op.kind == OP_CONTROL);
  end

  // ---------------------------------------------------------------------------
  // Control op results
  // ---------------------------------------------------------------------------
  logic             ctl_ok;
  logic [3:0][63:0] ctl_data;

  always_comb begin
    ctl_ok   = 1'b0;
    ctl_data = '0;
    if (op.kind == OP_CONTROL) begin
      case (op.ctl)
        CTL_READ_ACCOUNT: begin
          ctl_ok                     = 1'b1;
          {ctl_data[1], ctl_data[0]} = 128'(reserved);
        end
        CTL_READ_PAIR: begin
          ctl_ok      = pair_found;
          ctl_data[0] = 64'(pair_position);
          ctl_data[1] = 64'(pair_open_buys);
          ctl_data[2] = 64'(pair_open_sells);
        end
        CTL_LOAD_POSITION: ctl_ok = load_ok;
        CTL_READ_ORDER: begin
          ctl_ok   = order_found;
          ctl_data = order_data;
        end
        CTL_READ_THROTTLE: begin
          ctl_ok      = 1'b1;
          ctl_data[0] = account_tat[0];
          ctl_data[1] = account_tat[1];
        end
        CTL_READ_TRADER, CTL_READ_FIRM: begin
          ctl_ok                     = 1'b1;
          {ctl_data[1], ctl_data[0]} = 128'(level_reserved);
        end
        default:           ctl_ok = 1'b0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict at c9
  // ---------------------------------------------------------------------------
  verdict_t next_verdict;

  always_comb begin
    next_verdict             = '0;
    next_verdict.seq         = op.seq;
    next_verdict.kind        = op.kind;
    next_verdict.now         = op.now;
    next_verdict.approve     = commit;
    next_verdict.fail        = bitmap;
    next_verdict.rate_fail   = bitmap[CHK_RATE] ? rate_fail : '0;
    next_verdict.short_fail  = bitmap[CHK_SHORT_SALE] ? stat.data.short_fail : '0;
    next_verdict.credit_fail = bitmap[CHK_CREDIT] ? credit_levels : '0;
    next_verdict.kill_fail   = bitmap[CHK_KILL_ACCOUNT] ? kill_levels : '0;
    next_verdict.port        = op.port;
    next_verdict.session     = op.session;
    next_verdict.account     = op.account;
    next_verdict.side        = op.side;
    next_verdict.sym_key     = op.sym_key;
    next_verdict.coid        = op.coid;
    next_verdict.qty         = op.qty;
    next_verdict.price       = op.price;
    next_verdict.notional    = stat.data.notional;
    next_verdict.ctl         = (op.kind == OP_CONTROL) ? op.ctl : CTL_NONE;
    next_verdict.ctl_ok      = ctl_ok;
    next_verdict.ctl_data    = ctl_data;
    if (level_known && (bitmap & (FIELD_MASK | 32'h1)) == '0) begin
      next_verdict.firm   = firm_q[LAST];
      next_verdict.trader = trader_q[LAST];
    end
    if (generated) begin
      next_verdict.notional     = '0;
      next_verdict.qty          = '0;
      next_verdict.price        = '0;
      next_verdict.firm         = firm_q[LAST];
      next_verdict.trader       = trader_q[LAST];
      next_verdict.generated    = 1'b1;
      next_verdict.cancel_scope = cancel_scope;
      next_verdict.gen_outcome  = gen_outcome;
    end
    if (op.kind == OP_REPORT) begin
      next_verdict.rpt         = op.rpt;
      next_verdict.rpt_outcome = cost_q.outcome;
      if (cost_q.release_valid) next_verdict.released = cost_q.release_notional;
    end
  end

  logic     verdict_valid;
  verdict_t verdict_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid <= 1'b0;
    end else begin
      verdict_valid <= valid_q[LAST];
    end
  end

  always_ff @(posedge clk) begin
    verdict_data <= next_verdict;
  end

  assign verdict.valid = verdict_valid;
  assign verdict.data  = verdict_data;

endmodule
