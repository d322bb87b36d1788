// =============================================================================
// pbr_exposure.sv : account notional, risk limits and pair positions
// =============================================================================

module pbr_exposure
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage records carry fields that this unit does not read
    /* verilator lint_off UNUSEDSIGNAL */

    // Op at c4
    input logic                    key_valid,
    input cg_key_t                 key,
    input logic                    key_control,
    input ctl_kind_e               key_ctl,
    input logic signed [POS_W-1:0] key_position,

    // Reservation and release at c7
    input cg_cost_t cost,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commit of the op in c8
    input logic commit,

    // Credit check and reserved notional seen by the op in c8
    output logic                  credit_fail,
    output logic [NOTIONAL_W-1:0] reserved,

    // Stage bus to the pair table
    pbr_pair_if.exposure pair,

    pbr_cfg_if.unit cfg
);

  // ---------------------------------------------------------------------------
  // Widths and records
  // ---------------------------------------------------------------------------
  localparam int unsigned WIDE_W = POS_W + 2;
  localparam int unsigned LIMITS_W = NOTIONAL_W + 2 * POS_W;
  localparam int unsigned LIMIT_WORD_W = 64;
  localparam int unsigned CREDIT_WORD_W = 96;

  // Shadow words of an ACCOUNT_RISK entry
  localparam int unsigned CREDIT_WORD = 0;
  localparam int unsigned STP_WORD = 3;
  localparam int unsigned LONG_WORD = 4;
  localparam int unsigned SHORT_WORD = 6;

  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef struct packed {
    logic                    active;
    logic                    in_range;
    logic [ACCOUNT_W-1:0]    account;
    logic [KEY_W-1:0]        sym_key;
    logic [PAIR_BKT_W-1:0]   pair0;
    logic [PAIR_BKT_W-1:0]   pair1;
    logic                    buy;
    ctl_kind_e               ctl;
    logic signed [POS_W-1:0] position;
  } stage_t;

  typedef struct packed {
    logic [POS_W-1:0]      short_limit;
    logic [POS_W-1:0]      long_limit;
    logic [NOTIONAL_W-1:0] credit_limit;
  } limits_t;

  // Stages from the key (c4) to the commit (c8)
  localparam int unsigned FIRST = 4;
  localparam int unsigned LAST = 8;

  stage_t stage_in;
  stage_t stage    [FIRST:LAST];
  logic   active   [FIRST:LAST];

  // ---------------------------------------------------------------------------
  // Stage records
  // ---------------------------------------------------------------------------
  always_comb begin
    stage_in.active   = key_valid & (key.active | key_control);
    stage_in.in_range = 32'(key.account) < N_ACCOUNTS;
    stage_in.account  = key.account;
    stage_in.sym_key  = key.sym_key;
    stage_in.pair0    = key.pair0;
    stage_in.pair1    = key.pair1;
    stage_in.buy      = key.side == SIDE_E_BUY;
    stage_in.ctl      = key_ctl;
    stage_in.position = key_position;
  end

  pbr_stage_pipe #(
      .T    (stage_t),
      .FIRST(FIRST),
      .LAST (LAST)
  ) u_stages (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(stage_in.active),
      .in_data (stage_in),
      .valid   (active),
      .data    (stage)
  );

  // ---------------------------------------------------------------------------
  // Matches against the op in c8, used by each stage one cycle later
  // ---------------------------------------------------------------------------
  logic account_eq   [FIRST:LAST-1];
  logic account_match[FIRST+1:LAST];

  always_comb begin
    for (int s = FIRST; s < LAST; s++) begin
      account_eq[s] = active[s] & active[LAST] & (stage[s].account == stage[LAST].account);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = FIRST + 1; s <= LAST; s++) account_match[s] <= account_eq[s-1];
  end

  // ---------------------------------------------------------------------------
  // Sweep and config write ports
  // ---------------------------------------------------------------------------
  logic                 sweep_account;
  logic [ACCOUNT_W-1:0] sweep_account_addr;

  assign sweep_account      = cfg.sweep & (32'(cfg.sweep_addr) < N_ACCOUNTS);
  assign sweep_account_addr = ACCOUNT_W'(cfg.sweep_addr);

  localparam logic [CREDIT_WORD_W-1:0] NOTIONAL_MAX = CREDIT_WORD_W'((97'(1) << NOTIONAL_W) - 97'(1));
  localparam logic [LIMIT_WORD_W-1:0] POSITION_MAX = LIMIT_WORD_W'((65'(1) << POS_W) - 65'(1));

  function automatic logic [NOTIONAL_W-1:0] saturate_notional(
      input logic [CREDIT_WORD_W-1:0] value);
    if ((value & ~NOTIONAL_MAX) != '0) return '1;
    return value[NOTIONAL_W-1:0];
  endfunction

  function automatic logic [POS_W-1:0] saturate_position(input logic [LIMIT_WORD_W-1:0] value);
    if ((value & ~POSITION_MAX) != '0) return '1;
    return value[POS_W-1:0];
  endfunction

  limits_t cfg_limits;
  logic    cfg_limits_we;

  always_comb begin
    cfg_limits.credit_limit = saturate_notional(cfg.data[32*CREDIT_WORD+:CREDIT_WORD_W]);
    cfg_limits.long_limit = saturate_position(cfg.data[32*LONG_WORD+:LIMIT_WORD_W]);
    cfg_limits.short_limit = saturate_position(cfg.data[32*SHORT_WORD+:LIMIT_WORD_W]);
    cfg_limits_we = cfg.valid & (cfg.table_id == CFG_ACCOUNT_RISK) & (cfg.index < N_ACCOUNTS);
  end

  // ---------------------------------------------------------------------------
  // Account risk limits, sampled at c4
  // ---------------------------------------------------------------------------
  // The position limits sit above the credit limit and are stored only with
  // the pair table. Without it they read as zero and have no load.
  localparam int unsigned STORED_W = PAIR_LIMIT_EN ? LIMITS_W : NOTIONAL_W;

  // Without the pair table the position limits of a write are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [LIMITS_W-1:0] cfg_limits_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [STORED_W-1:0] limits_rdata;
  limits_t                limits          [FIRST+2:LAST-1];

  assign cfg_limits_bits = cfg_limits;

  pbr_ram_1r1w #(
      .DEPTH(N_ACCOUNTS),
      .WIDTH(STORED_W)
  ) u_limits (
      .clk  (clk),
      .we   (sweep_account | cfg_limits_we),
      .waddr(sweep_account ? sweep_account_addr : ACCOUNT_W'(cfg.index)),
      .wdata(sweep_account ? STORED_W'(0) : cfg_limits_bits[STORED_W-1:0]),
      .re   (stage[FIRST].active),
      .raddr(stage[FIRST].account),
      .rdata(limits_rdata)
  );

  always_ff @(posedge clk) begin
    limits[FIRST+2] <= LIMITS_W'(limits_rdata);
    limits[FIRST+3] <= limits[FIRST+2];
  end

  // ---------------------------------------------------------------------------
  // Bounds and deltas at c7
  // ---------------------------------------------------------------------------
  logic                  check_q;
  logic                  credit_under_q;
  logic                  credit_any_q;
  logic [NOTIONAL_W-1:0] credit_bound_q;
  logic [NOTIONAL_W-1:0] reserved_delta_q;
  logic                  reserved_change_q;

  logic [NOTIONAL_W-1:0] credit_bound;
  logic                  credit_under;
  // The low bit only carries in
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NOTIONAL_W+1:0] credit_difference;
  /* verilator lint_on UNUSEDSIGNAL */

  // Limit minus cost on a prefix adder, as limit + ~cost + 1. The carry in
  // enters through a low bit set in both operands, and the sign bit on top
  // flags a cost above the limit.
  pbr_prefix_adder #(
      .WIDTH(NOTIONAL_W + 2)
  ) u_credit_bound (
      .a  ({1'b0, limits[LAST-1].credit_limit, 1'b1}),
      .b  ({1'b1, ~cost.cost, 1'b1}),
      .sum(credit_difference)
  );

  // Cost minus release on a prefix adder, with the carry in through the low
  // bit. The plain subtract follows the release fields, which arrive late
  // from the book, and synthesis built it as a ripple chain that missed the
  // clock.
  // The low bit only carries in
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NOTIONAL_W:0] release_difference;
  /* verilator lint_on UNUSEDSIGNAL */

  pbr_prefix_adder #(
      .WIDTH(NOTIONAL_W + 1)
  ) u_release_difference (
      .a  ({cost.cost, 1'b1}),
      .b  ({~cost.release_notional, 1'b1}),
      .sum(release_difference)
  );

  assign credit_bound = credit_difference[NOTIONAL_W:1];
  assign credit_under = credit_difference[NOTIONAL_W+1];

  always_ff @(posedge clk) begin
    check_q           <= cost.check;
    credit_any_q      <= cost.cost != '0;
    credit_under_q    <= credit_under;
    credit_bound_q    <= credit_bound;
    reserved_delta_q  <= cost.release_valid ? release_difference[NOTIONAL_W:1] : cost.cost;
    reserved_change_q <= (cost.cost != '0) | (cost.release_valid & (cost.release_notional != '0));
  end

  // ---------------------------------------------------------------------------
  // Reserved notional with forwarding from the last write
  // ---------------------------------------------------------------------------
  logic                  account_we;
  logic                  last_account_we;
  logic [ ACCOUNT_W-1:0] last_account;
  logic [NOTIONAL_W-1:0] last_reserved;

  logic [NOTIONAL_W-1:0] reserved_rdata;
  logic                  bypass_reserved_hit;
  logic [NOTIONAL_W-1:0] bypass_reserved;
  logic [NOTIONAL_W-1:0] reserved_seen       [FIRST+1:LAST-1];
  logic [NOTIONAL_W-1:0] reserved_q          [  FIRST+2:LAST];
  logic [NOTIONAL_W-1:0] reserved_next;

  // The RAM is written one cycle after the commit from the last-write
  // registers, because each data bit fans out to every macro row.
  pbr_ram_1r1w #(
      .DEPTH(N_ACCOUNTS),
      .WIDTH(NOTIONAL_W)
  ) u_reserved (
      .clk  (clk),
      .we   (sweep_account | last_account_we),
      .waddr(sweep_account ? sweep_account_addr : last_account),
      .wdata(sweep_account ? NOTIONAL_W'(0) : last_reserved),
      .re   (stage[FIRST].active),
      .raddr(stage[FIRST].account),
      .rdata(reserved_rdata)
  );

  // A read in the cycle of the late write returns the old word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_reserved_hit <= 1'b0;
    end else begin
      bypass_reserved_hit <= last_account_we & (stage[FIRST].account == last_account);
    end
  end

  always_ff @(posedge clk) begin
    bypass_reserved <= last_reserved;
  end

  // The late write is older than the last commit, so it is merged first
  always_comb begin
    for (int s = FIRST + 1; s <= LAST - 1; s++) begin
      if (s == FIRST + 1) begin
        reserved_seen[s] = bypass_reserved_hit ? bypass_reserved : reserved_rdata;
      end else begin
        reserved_seen[s] = reserved_q[s];
      end
      if (last_account_we && account_match[s]) reserved_seen[s] = last_reserved;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = FIRST + 2; s <= LAST; s++) reserved_q[s] <= reserved_seen[s-1];
  end

  // Both candidates are compared and advanced before the forwarding select
  logic                  use_last_reserved;
  (* keep *)logic                  credit_over_stage;
  (* keep *)logic                  credit_over_last;
  logic [NOTIONAL_W-1:0] stage_sum;
  logic [NOTIONAL_W-1:0] last_sum;

  pbr_prefix_adder #(
      .WIDTH(NOTIONAL_W)
  ) u_stage_sum (
      .a  (reserved_q[LAST]),
      .b  (reserved_delta_q),
      .sum(stage_sum)
  );

  pbr_prefix_adder #(
      .WIDTH(NOTIONAL_W)
  ) u_last_sum (
      .a  (last_reserved),
      .b  (reserved_delta_q),
      .sum(last_sum)
  );

  // Each compare is the sign of bound - reserved on a prefix adder, because
  // synthesis builds the plain compare as a ripple chain when it guesses
  // there is time to spare, and the commit then misses the clock.
  // Only the sign is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NOTIONAL_W+1:0] stage_difference;
  logic [NOTIONAL_W+1:0] last_difference;
  /* verilator lint_on UNUSEDSIGNAL */

  pbr_prefix_adder #(
      .WIDTH(NOTIONAL_W + 2)
  ) u_credit_over_stage (
      .a  ({1'b0, credit_bound_q, 1'b1}),
      .b  ({1'b1, ~reserved_q[LAST], 1'b1}),
      .sum(stage_difference)
  );

  pbr_prefix_adder #(
      .WIDTH(NOTIONAL_W + 2)
  ) u_credit_over_last (
      .a  ({1'b0, credit_bound_q, 1'b1}),
      .b  ({1'b1, ~last_reserved, 1'b1}),
      .sum(last_difference)
  );

  assign use_last_reserved = last_account_we & account_match[LAST];
  assign credit_over_stage = stage_difference[NOTIONAL_W+1];
  assign credit_over_last = last_difference[NOTIONAL_W+1];
  assign reserved = use_last_reserved ? last_reserved : reserved_q[LAST];
  assign reserved_next = use_last_reserved ? last_sum : stage_sum;
  assign account_we = active[LAST] & stage[LAST].in_range & commit & reserved_change_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_account_we <= 1'b0;
    end else begin
      last_account_we <= account_we;
    end
  end

  always_ff @(posedge clk) begin
    last_account  <= stage[LAST].account;
    last_reserved <= reserved_next;
  end

  // ---------------------------------------------------------------------------
  // Credit check
  // ---------------------------------------------------------------------------
  assign credit_fail = check_q & credit_any_q &
      (credit_under_q | (use_last_reserved ? credit_over_last : credit_over_stage));

  // ---------------------------------------------------------------------------
  // Pair bounds and stage bus
  // ---------------------------------------------------------------------------
  if (PAIR_LIMIT_EN) begin : g_pair

    // Pair and bucket matches against the op in c8
    logic       pair_eq     [FIRST:LAST-1];
    logic [1:0] bucket_eq   [FIRST:LAST-1];
    logic       pair_match  [FIRST+1:LAST];
    logic [1:0] bucket_match[FIRST+1:LAST];

    always_comb begin
      for (int s = FIRST; s < LAST; s++) begin
        pair_eq[s] = account_eq[s] & (stage[s].sym_key == stage[LAST].sym_key);
        bucket_eq[s][0] = active[s] & active[LAST] & (stage[s].pair0 == stage[LAST].pair0);
        bucket_eq[s][1] = active[s] & active[LAST] & (stage[s].pair1 == stage[LAST].pair1);
      end
    end

    always_ff @(posedge clk) begin
      for (int s = FIRST + 1; s <= LAST; s++) begin
        pair_match[s]   <= pair_eq[s-1];
        bucket_match[s] <= bucket_eq[s-1];
      end
    end

    // Bounds and deltas at c7
    logic              need_pair_q;
    logic              quantity_any_q;
    logic              release_q;
    wide_t             long_bound_q;
    wide_t             short_bound_q;
    logic  [POS_W-1:0] delta_position_q;
    logic  [POS_W-1:0] delta_buys_q;
    logic  [POS_W-1:0] delta_sells_q;
    wide_t             delta_long_q;
    wide_t             delta_short_q;

    wide_t             quantity_wide;
    wide_t             buys_delta;
    wide_t             sells_delta;
    wide_t             long_delta;
    wide_t             short_delta;

    // Release deltas on prefix adders, because the release fields arrive late
    // from the book and synthesis built the plain arithmetic as ripple chains
    // that missed the clock. The long side is position + ~buy + 1, with the
    // carry in through a low bit set in both operands. The short side is
    // ~position + ~sell + 2, and one carry-save step folds in the constant.
    localparam wide_t TWO = wide_t'(2);

    wide_t            release_position;
    wide_t            release_buys;
    wide_t            release_sells;
    // The low bit only carries in
    /* verilator lint_off UNUSEDSIGNAL */
    logic  [WIDE_W:0] release_long;
    /* verilator lint_on UNUSEDSIGNAL */
    wide_t            short_save_sum;
    // The carry out of the top bit is dropped
    /* verilator lint_off UNUSEDSIGNAL */
    wide_t            short_save_majority;
    /* verilator lint_on UNUSEDSIGNAL */
    wide_t            short_save_carry;
    wide_t            release_short;

    assign release_position = wide_t'(cost.position_delta);
    assign release_buys     = wide_t'({1'b0, cost.release_buy});
    assign release_sells    = wide_t'({1'b0, cost.release_sell});

    pbr_prefix_adder #(
        .WIDTH(WIDE_W + 1)
    ) u_release_long (
        .a  ({release_position, 1'b1}),
        .b  ({~release_buys, 1'b1}),
        .sum(release_long)
    );

    assign short_save_sum = ~release_position ^ ~release_sells ^ TWO;
    assign short_save_majority = (~release_position & ~release_sells) |
        ((~release_position | ~release_sells) & TWO);
    assign short_save_carry = {short_save_majority[WIDE_W-2:0], 1'b0};

    pbr_prefix_adder #(
        .WIDTH(WIDE_W)
    ) u_release_short (
        .a  (short_save_sum),
        .b  (short_save_carry),
        .sum(release_short)
    );

    // Limit less growth, on prefix adders with the carry in through a low bit
    // set in both operands, for the same reason as the release deltas
    assign quantity_wide = wide_t'({1'b0, cost.dq});

    // The low bit only carries in
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIDE_W:0] long_bound;
    logic [WIDE_W:0] short_bound;
    /* verilator lint_on UNUSEDSIGNAL */

    pbr_prefix_adder #(
        .WIDTH(WIDE_W + 1)
    ) u_long_bound (
        .a  ({wide_t'({1'b0, limits[LAST-1].long_limit}), 1'b1}),
        .b  ({~quantity_wide, 1'b1}),
        .sum(long_bound)
    );

    pbr_prefix_adder #(
        .WIDTH(WIDE_W + 1)
    ) u_short_bound (
        .a  ({wide_t'({1'b0, limits[LAST-1].short_limit}), 1'b1}),
        .b  ({~quantity_wide, 1'b1}),
        .sum(short_bound)
    );

    // A report moves the pair by its release and fill, an order by its growth
    always_comb begin
      if (cost.release_valid) begin
        buys_delta  = -release_buys;
        sells_delta = -release_sells;
        long_delta  = release_long[WIDE_W:1];
        short_delta = release_short;
      end else begin
        buys_delta  = stage[LAST-1].buy ? quantity_wide : '0;
        sells_delta = stage[LAST-1].buy ? '0 : quantity_wide;
        long_delta  = buys_delta;
        short_delta = sells_delta;
      end
    end

    always_ff @(posedge clk) begin
      need_pair_q      <= cost.need_pair;
      quantity_any_q   <= cost.dq != '0;
      release_q        <= cost.release_valid;
      long_bound_q     <= long_bound[WIDE_W:1];
      short_bound_q    <= short_bound[WIDE_W:1];
      delta_position_q <= cost.release_valid ? cost.position_delta : '0;
      delta_buys_q     <= POS_W'(buys_delta);
      delta_sells_q    <= POS_W'(sells_delta);
      delta_long_q     <= long_delta;
      delta_short_q    <= short_delta;
    end

    // Self-trade enable, sampled at c4 like the limits. The bit has its own
    // flop array, because in the limits RAM it would take a whole extra
    // column of macros (the limits fill three columns exactly).
    logic stp_enable;

    if (STP_EN) begin : g_stp
      logic stp_rdata;
      logic stp_q[FIRST+2:LAST];

      pbr_ram_1r1w #(
          .DEPTH(N_ACCOUNTS),
          .WIDTH(1)
      ) u_stp_enable (
          .clk  (clk),
          .we   (sweep_account | cfg_limits_we),
          .waddr(sweep_account ? sweep_account_addr : ACCOUNT_W'(cfg.index)),
          .wdata(~sweep_account & cfg.data[32*STP_WORD]),
          .re   (stage[FIRST].active),
          .raddr(stage[FIRST].account),
          .rdata(stp_rdata)
      );

      always_ff @(posedge clk) begin
        stp_q[FIRST+2] <= stp_rdata;
        for (int s = FIRST + 3; s <= LAST; s++) stp_q[s] <= stp_q[s-1];
      end

      assign stp_enable = stp_q[LAST];
    end else begin : g_no_stp
      assign stp_enable = 1'b0;
    end

    // Stage bus to the table
    always_comb begin
      pair.lookup         = active[FIRST];
      pair.lookup_account = stage[FIRST].account;
      pair.lookup_sym_key = stage[FIRST].sym_key;
      pair.lookup_bucket0 = stage[FIRST].pair0;
      pair.lookup_bucket1 = stage[FIRST].pair1;
      pair.tag_valid      = active[FIRST+1];
      pair.tag_account    = stage[FIRST+1].account;
      pair.tag_sym_key    = stage[FIRST+1].sym_key;
      for (int s = FIRST + 1; s <= LAST; s++) begin
        pair.same_pair[s]   = pair_match[s];
        pair.same_bucket[s] = bucket_match[s];
      end
      pair.op_active      = active[LAST];
      pair.op_account     = stage[LAST].account;
      pair.op_sym_key     = stage[LAST].sym_key;
      pair.op_bucket0     = stage[LAST].pair0;
      pair.op_bucket1     = stage[LAST].pair1;
      pair.op_buy         = stage[LAST].buy;
      pair.op_load        = stage[LAST].ctl == CTL_LOAD_POSITION;
      pair.op_position    = stage[LAST].position;
      pair.op_release     = release_q & stage[LAST].in_range;
      pair.commit         = commit;
      pair.check          = check_q;
      pair.stp_enable     = stp_enable;
      pair.need_pair      = need_pair_q;
      pair.quantity_any   = quantity_any_q;
      pair.long_bound     = long_bound_q;
      pair.short_bound    = short_bound_q;
      pair.delta_position = delta_position_q;
      pair.delta_buys     = delta_buys_q;
      pair.delta_sells    = delta_sells_q;
      pair.delta_long     = delta_long_q;
      pair.delta_short    = delta_short_q;
    end

  end

endmodule
