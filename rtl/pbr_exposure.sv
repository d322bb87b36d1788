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
    input ctl_kind_e               key_ctl,
    input logic signed [POS_W-1:0] key_position,

    // Reservation and release at c7
    input cg_cost_t cost,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commit of the op in c8
    input logic commit,

    // Check results and state seen by the op in c8
    output logic                         credit_fail,
    output logic                         long_fail,
    output logic                         short_fail,
    output logic                         pair_full,
    output logic        [NOTIONAL_W-1:0] reserved,
    output logic                         pair_found,
    output logic signed [     POS_W-1:0] pair_position,
    output logic        [     POS_W-1:0] pair_open_buys,
    output logic        [     POS_W-1:0] pair_open_sells,
    output logic                         load_ok,

    pbr_cfg_if.unit cfg
);

  // ---------------------------------------------------------------------------
  // Widths and records
  // ---------------------------------------------------------------------------
  localparam int unsigned WIDE_W = POS_W + 2;
  localparam int unsigned LIMIT_W = NOTIONAL_W + 2 * POS_W;
  localparam int unsigned LIMIT_WORD_W = 64;
  localparam int unsigned CREDIT_WORD_W = 96;

  // Shadow words of an ACCOUNT_RISK entry
  localparam int unsigned CREDIT_WORD = 0;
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
  } context_t;

  typedef struct packed {
    logic [POS_W-1:0]      short_limit;
    logic [POS_W-1:0]      long_limit;
    logic [NOTIONAL_W-1:0] credit_limit;
  } limits_t;

  // Stages from the key (c4) to the commit (c8)
  localparam int unsigned FIRST = 4;
  localparam int unsigned LAST = 8;

  context_t ctx_in;
  context_t ctx_q  [FIRST+1:LAST];
  context_t ctx    [  FIRST:LAST];
  logic     valid  [FIRST+1:LAST];

  // ---------------------------------------------------------------------------
  // Stage context
  // ---------------------------------------------------------------------------
  always_comb begin
    ctx_in.active   = key_valid & key.active;
    ctx_in.in_range = 32'(key.account) < N_ACCOUNTS;
    ctx_in.account  = key.account;
    ctx_in.sym_key  = key.sym_key;
    ctx_in.pair0    = key.pair0;
    ctx_in.pair1    = key.pair1;
    ctx_in.buy      = key.side == SIDE_E_BUY;
    ctx_in.ctl      = key_ctl;
    ctx_in.position = key_position;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = FIRST + 1; s <= LAST; s++) valid[s] <= 1'b0;
    end else begin
      valid[FIRST+1] <= ctx_in.active;
      for (int s = FIRST + 2; s <= LAST; s++) valid[s] <= valid[s-1];
    end
  end

  always_ff @(posedge clk) begin
    ctx_q[FIRST+1] <= ctx_in;
    for (int s = FIRST + 2; s <= LAST; s++) ctx_q[s] <= ctx_q[s-1];
  end

  logic active[FIRST:LAST];

  always_comb begin
    ctx[FIRST]    = ctx_in;
    active[FIRST] = ctx_in.active;
    for (int s = FIRST + 1; s <= LAST; s++) begin
      ctx[s]    = ctx_q[s];
      active[s] = valid[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Matches against the op in c8, used by each stage one cycle later
  // ---------------------------------------------------------------------------
  logic account_eq[FIRST:LAST-1];
  logic pair_eq[FIRST:LAST-1];
  logic bucket0_eq[FIRST:LAST-1];
  logic bucket1_eq[FIRST:LAST-1];

  logic account_match[FIRST+1:LAST];
  // Pair matches have no reader when the pair table is left out
  /* verilator lint_off UNUSEDSIGNAL */
  logic pair_match[FIRST+1:LAST];
  logic [1:0] bucket_match[FIRST+1:LAST];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int s = FIRST; s < LAST; s++) begin
      account_eq[s] = active[s] & active[LAST] & (ctx[s].account == ctx[LAST].account);
      pair_eq[s]    = account_eq[s] & (ctx[s].sym_key == ctx[LAST].sym_key);
      bucket0_eq[s] = active[s] & active[LAST] & (ctx[s].pair0 == ctx[LAST].pair0);
      bucket1_eq[s] = active[s] & active[LAST] & (ctx[s].pair1 == ctx[LAST].pair1);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = FIRST + 1; s <= LAST; s++) begin
      account_match[s] <= account_eq[s-1];
      pair_match[s]    <= pair_eq[s-1];
      bucket_match[s]  <= {bucket1_eq[s-1], bucket0_eq[s-1]};
    end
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
  limits_t limits_rdata;
  limits_t limits[FIRST+2:LAST-1];

  pbr_ram_1r1w #(
      .DEPTH(N_ACCOUNTS),
      .WIDTH(LIMIT_W)
  ) u_limits (
      .clk  (clk),
      .we   (sweep_account | cfg_limits_we),
      .waddr(sweep_account ? sweep_account_addr : ACCOUNT_W'(cfg.index)),
      .wdata(sweep_account ? LIMIT_W'(0) : LIMIT_W'(cfg_limits)),
      .re   (ctx[FIRST].active),
      .raddr(ctx[FIRST].account),
      .rdata(limits_rdata)
  );

  always_ff @(posedge clk) begin
    limits[FIRST+2] <= limits_rdata;
    limits[FIRST+3] <= limits[FIRST+2];
  end

  // ---------------------------------------------------------------------------
  // Bounds and deltas at c7
  // ---------------------------------------------------------------------------
  logic                   check_q;
  logic                   credit_under_q;
  logic                   credit_any_q;
  logic  [NOTIONAL_W-1:0] credit_bound_q;
  logic  [NOTIONAL_W-1:0] reserved_delta_q;
  logic                   reserved_change_q;

  // Pair bounds and deltas have no reader when the pair table is left out
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   need_pair_q;
  logic                   dq_any_q;
  wide_t                  long_bound_q;
  wide_t                  short_bound_q;
  logic  [     POS_W-1:0] delta_position_q;
  logic  [     POS_W-1:0] delta_buys_q;
  logic  [     POS_W-1:0] delta_sells_q;
  wide_t                  delta_long_q;
  wide_t                  delta_short_q;
  /* verilator lint_on UNUSEDSIGNAL */

  wide_t                  dq_wide;
  wide_t                  buys_delta;
  wide_t                  sells_delta;
  wide_t                  long_delta;
  wide_t                  short_delta;

  logic  [NOTIONAL_W-1:0] credit_bound;
  logic                   credit_under;
  // The low bit only carries in
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [NOTIONAL_W+1:0] credit_difference;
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

  assign credit_bound = credit_difference[NOTIONAL_W:1];
  assign credit_under = credit_difference[NOTIONAL_W+1];

  // A report moves the pair by its release and fill, an order by its growth
  always_comb begin
    dq_wide = wide_t'({1'b0, cost.dq});
    if (cost.release_valid) begin
      buys_delta  = -wide_t'({1'b0, cost.release_buy});
      sells_delta = -wide_t'({1'b0, cost.release_sell});
      long_delta  = wide_t'(cost.position_delta) - wide_t'({1'b0, cost.release_buy});
      short_delta = -(wide_t'(cost.position_delta) + wide_t'({1'b0, cost.release_sell}));
    end else begin
      buys_delta  = ctx[LAST-1].buy ? dq_wide : '0;
      sells_delta = ctx[LAST-1].buy ? '0 : dq_wide;
      long_delta  = buys_delta;
      short_delta = sells_delta;
    end
  end

  always_ff @(posedge clk) begin
    check_q           <= cost.check;
    need_pair_q       <= cost.need_pair;
    credit_any_q      <= cost.cost != '0;
    credit_under_q    <= credit_under;
    credit_bound_q    <= credit_bound;
    reserved_delta_q  <= cost.release_valid ? cost.cost - cost.release_notional : cost.cost;
    reserved_change_q <= (cost.cost != '0) | (cost.release_valid & (cost.release_notional != '0));
    dq_any_q          <= cost.dq != '0;
    long_bound_q      <= wide_t'({1'b0, limits[LAST-1].long_limit}) - dq_wide;
    short_bound_q     <= wide_t'({1'b0, limits[LAST-1].short_limit}) - dq_wide;
    delta_position_q  <= cost.release_valid ? cost.position_delta : '0;
    delta_buys_q      <= POS_W'(buys_delta);
    delta_sells_q     <= POS_W'(sells_delta);
    delta_long_q      <= long_delta;
    delta_short_q     <= short_delta;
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
      .re   (ctx[FIRST].active),
      .raddr(ctx[FIRST].account),
      .rdata(reserved_rdata)
  );

  // A read in the cycle of the late write returns the old word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_reserved_hit <= 1'b0;
    end else begin
      bypass_reserved_hit <= last_account_we & (ctx[FIRST].account == last_account);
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

  assign use_last_reserved = last_account_we & account_match[LAST];
  assign credit_over_stage = reserved_q[LAST] > credit_bound_q;
  assign credit_over_last = last_reserved > credit_bound_q;
  assign reserved = use_last_reserved ? last_reserved : reserved_q[LAST];
  assign reserved_next = use_last_reserved ? last_sum : stage_sum;
  assign account_we = active[LAST] & ctx[LAST].in_range & commit & reserved_change_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_account_we <= 1'b0;
    end else begin
      last_account_we <= account_we;
    end
  end

  always_ff @(posedge clk) begin
    last_account  <= ctx[LAST].account;
    last_reserved <= reserved_next;
  end

  // ---------------------------------------------------------------------------
  // Credit check
  // ---------------------------------------------------------------------------
  assign credit_fail = check_q & credit_any_q &
      (credit_under_q | (use_last_reserved ? credit_over_last : credit_over_stage));

  // ---------------------------------------------------------------------------
  // Pair table
  // ---------------------------------------------------------------------------
  // Write and view summary for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic pair_we;
  logic pair_freed;
  logic pair_empty;
  logic pair_target_free;
  logic pair_hit_free;
  /* verilator lint_on UNUSEDSIGNAL */

  if (PAIR_LIMIT_EN) begin : g_pair

    localparam int unsigned BANKS = 2;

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

    // The bucket of a write is matched ahead, outside the merge
    /* verilator lint_off UNUSEDSIGNAL */
    function automatic view_t merge(input view_t current, input logic same_pair,
                                    input logic [BANKS-1:0] same_bucket, input write_t write);
      view_t result;
      result = current;
      if (write.we && same_pair) begin
        result.hit         = write.entry.valid;
        result.bank        = write.bank;
        result.way         = write.way;
        result.position    = write.entry.position;
        result.open_buys   = write.entry.open_buys;
        result.open_sells  = write.entry.open_sells;
        result.worst_long  = write.worst_long;
        result.worst_short = write.worst_short;
      end
      if (write.we && same_bucket[write.bank]) begin
        result.free[write.bank][write.way] = ~write.entry.valid;
      end
      return result;
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // Bucket RAMs, one per bank and way. They are written one cycle after the
    // commit from the last-write registers, because each data bit fans out to
    // every macro row. A read in that cycle takes the write through a bypass.
    logic   [PAIR_BKT_W-1:0] sweep_bucket;
    logic                    sweep_pair;
    write_t                  pair_write;
    write_t                  last_write;
    write_t                  bypass_write;
    logic                    bypass_pair;
    logic   [     BANKS-1:0] bypass_bucket;
    entry_t                  rdata         [BANKS][PAIR_WAYS];

    assign sweep_pair   = cfg.sweep & (32'(cfg.sweep_addr) < PAIR_BUCKETS);
    assign sweep_bucket = PAIR_BKT_W'(cfg.sweep_addr);

    always_ff @(posedge clk) begin
      bypass_write <= last_write;
      bypass_pair      <= (ctx[FIRST].account == last_write.entry.account) &
          (ctx[FIRST].sym_key == last_write.entry.sym_key);
      bypass_bucket[0] <= ctx[FIRST].pair0 == last_write.bucket;
      bypass_bucket[1] <= ctx[FIRST].pair1 == last_write.bucket;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar w = 0; w < PAIR_WAYS; w++) begin : g_way
        logic way_we;

        assign way_we = last_write.we & (last_write.bank == 1'(b)) & (last_write.way == 2'(w));

        pbr_ram_1r1w #(
            .DEPTH(PAIR_BUCKETS),
            .WIDTH(ENTRY_W)
        ) u_way (
            .clk  (clk),
            .we   (sweep_pair | way_we),
            .waddr(sweep_pair ? sweep_bucket : last_write.bucket),
            .wdata(sweep_pair ? ENTRY_W'(0) : last_write.entry),
            .re   (ctx[FIRST].active),
            .raddr(b == 0 ? ctx[FIRST].pair0 : ctx[FIRST].pair1),
            .rdata(rdata[b][w])
        );
      end
    end

    // Tag compare at c5
    view_t                            from_ram;
    wide_t                            ram_worst_long;
    // The low bit only carries in
    /* verilator lint_off UNUSEDSIGNAL */
    logic  [ WIDE_W:0]                ram_worst_short;
    /* verilator lint_on UNUSEDSIGNAL */

    logic                             hit_found;
    logic                             hit_bank;
    logic  [      1:0]                hit_way;
    wide_t                            hit_position;
    wide_t                            hit_open_buys;
    wide_t                            hit_open_sells;
    logic  [BANKS-1:0][PAIR_WAYS-1:0] ram_free;

    always_comb begin
      hit_found      = 1'b0;
      hit_bank       = 1'b0;
      hit_way        = '0;
      hit_position   = '0;
      hit_open_buys  = '0;
      hit_open_sells = '0;
      for (int b = 0; b < BANKS; b++) begin
        for (int w = 0; w < PAIR_WAYS; w++) begin
          ram_free[b][w] = ~rdata[b][w].valid;
          if (rdata[b][w].valid && rdata[b][w].account == ctx[FIRST+1].account &&
              rdata[b][w].sym_key == ctx[FIRST+1].sym_key) begin
            hit_found      = 1'b1;
            hit_bank       = 1'(b);
            hit_way        = 2'(w);
            hit_position   = wide_t'(rdata[b][w].position);
            hit_open_buys  = wide_t'({1'b0, rdata[b][w].open_buys});
            hit_open_sells = wide_t'({1'b0, rdata[b][w].open_sells});
          end
        end
      end
    end

    // Worst cases on prefix adders, because they follow the tag compare. The
    // short side adds the inverted position, with the carry in entering
    // through a low bit set in both operands.
    pbr_prefix_adder #(
        .WIDTH(WIDE_W)
    ) u_ram_worst_long (
        .a  (hit_position),
        .b  (hit_open_buys),
        .sum(ram_worst_long)
    );

    pbr_prefix_adder #(
        .WIDTH(WIDE_W + 1)
    ) u_ram_worst_short (
        .a  ({hit_open_sells, 1'b1}),
        .b  ({~hit_position, 1'b1}),
        .sum(ram_worst_short)
    );

    always_comb begin
      from_ram.hit         = hit_found;
      from_ram.bank        = hit_bank;
      from_ram.way         = hit_way;
      from_ram.position    = POS_W'(hit_position);
      from_ram.open_buys   = POS_W'(hit_open_buys);
      from_ram.open_sells  = POS_W'(hit_open_sells);
      from_ram.worst_long  = ram_worst_long;
      from_ram.worst_short = ram_worst_short[WIDE_W:1];
      from_ram.free        = ram_free;
    end

    // The write that the RAM missed at c4 comes first
    view_t from_bypass;

    assign from_bypass = merge(from_ram, bypass_pair, bypass_bucket, bypass_write);

    // Forwarding, one write merged per stage
    view_t seen  [FIRST+1:LAST];
    view_t view_q[FIRST+2:LAST];

    always_comb begin
      for (int s = FIRST + 1; s <= LAST; s++) begin
        seen[s] = merge((s == FIRST + 1) ? from_bypass : view_q[s], pair_match[s], bucket_match[s],
                        last_write);
      end
    end

    always_ff @(posedge clk) begin
      for (int s = FIRST + 2; s <= LAST; s++) view_q[s] <= seen[s-1];
    end

    // Checks and allocation at c8
    view_t        view;
    logic         any_free;
    logic         free_bank;
    logic   [1:0] free_way;
    logic         load;
    logic         allocate;
    entry_t       updated;
    wide_t        updated_long;
    wide_t        updated_short;

    assign view     = seen[LAST];
    assign any_free = |view.free;
    assign load     = ctx[LAST].ctl == CTL_LOAD_POSITION;

    always_comb begin
      free_bank = 1'b0;
      free_way  = '0;
      for (int b = BANKS - 1; b >= 0; b--) begin
        for (int w = PAIR_WAYS - 1; w >= 0; w--) begin
          if (view.free[b][w]) begin
            free_bank = 1'(b);
            free_way  = 2'(w);
          end
        end
      end
    end

    // Position compares run on both candidates and are kept apart, because
    // synthesis otherwise moves the forwarding select ahead of one shared
    // compare and puts the high-fanout match at the head of the commit path.
    logic use_last_pair;
    (* keep *)logic long_over_stage;
    (* keep *)logic long_over_last;
    (* keep *)logic short_over_stage;
    (* keep *)logic short_over_last;
    logic long_over;
    logic short_over;

    assign use_last_pair    = last_write.we & pair_match[LAST];
    assign long_over_stage  = view_q[LAST].worst_long > long_bound_q;
    assign long_over_last   = last_write.worst_long > long_bound_q;
    assign short_over_stage = view_q[LAST].worst_short > short_bound_q;
    assign short_over_last  = last_write.worst_short > short_bound_q;
    assign long_over        = use_last_pair ? long_over_last : long_over_stage;
    assign short_over       = use_last_pair ? short_over_last : short_over_stage;
    assign long_fail        = check_q & dq_any_q & ctx[LAST].buy & long_over;
    assign short_fail       = check_q & dq_any_q & ~ctx[LAST].buy & short_over;
    assign pair_full        = active[LAST] & need_pair_q & ~view.hit & ~any_free;
    assign allocate         = (need_pair_q | load) & ~view.hit & any_free;

    // Entry after the op, with and without its commit
    entry_t changed;
    wide_t  changed_long;
    wide_t  changed_short;
    logic   changed_empty;
    logic   view_empty;

    // The sums follow the forwarding select in the commit cycle, so they are
    // parallel-prefix adders written out by hand. Synthesis builds the plain
    // operator here as a ripple chain, which misses the clock.
    function automatic wide_t prefix_sum(input wide_t a, input wide_t b, input logic carry_in);
      wide_t group_generate;
      wide_t group_propagate;
      wide_t carry;
      group_generate    = a & b;
      group_propagate   = a ^ b;
      group_generate[0] = group_generate[0] | (group_propagate[0] & carry_in);
      for (int span = 1; span < WIDE_W; span = span * 2) begin
        for (int i = WIDE_W - 1; i >= span; i--) begin
          group_generate[i]  = group_generate[i] | (group_propagate[i] & group_generate[i-span]);
          group_propagate[i] = group_propagate[i] & group_propagate[i-span];
        end
      end
      carry = {group_generate[WIDE_W-2:0], carry_in};
      return (a ^ b) ^ carry;
    endfunction

    wide_t position_wide;
    wide_t buys_wide;
    wide_t sells_wide;
    wide_t load_wide;

    always_comb begin
      position_wide   = wide_t'(view.position);
      buys_wide       = wide_t'({1'b0, view.open_buys});
      sells_wide      = wide_t'({1'b0, view.open_sells});
      load_wide       = wide_t'(ctx[LAST].position);
      changed.valid   = 1'b1;
      changed.account = ctx[LAST].account;
      changed.sym_key = ctx[LAST].sym_key;
      if (load) begin
        changed.position   = ctx[LAST].position;
        changed.open_buys  = view.open_buys;
        changed.open_sells = view.open_sells;
        changed_long       = prefix_sum(load_wide, buys_wide, 1'b0);
        changed_short      = prefix_sum(sells_wide, ~load_wide, 1'b1);
      end else begin
        changed.position = POS_W'(prefix_sum(position_wide, wide_t'(delta_position_q), 1'b0));
        changed.open_buys = POS_W'(prefix_sum(buys_wide, wide_t'(delta_buys_q), 1'b0));
        changed.open_sells = POS_W'(prefix_sum(sells_wide, wide_t'(delta_sells_q), 1'b0));
        changed_long = prefix_sum(view.worst_long, delta_long_q, 1'b0);
        changed_short = prefix_sum(view.worst_short, delta_short_q, 1'b0);
      end
    end

    assign changed_empty = (changed.position == '0) & (changed.open_buys == '0) &
        (changed.open_sells == '0);
    assign view_empty = (view.position == '0) & (view.open_buys == '0) & (view.open_sells == '0);

    // An entry is freed at write-back once it is empty
    always_comb begin
      if (commit) begin
        updated       = changed;
        updated.valid = ~changed_empty;
        updated_long  = changed_long;
        updated_short = changed_short;
      end else begin
        updated.valid      = ~view_empty;
        updated.account    = ctx[LAST].account;
        updated.sym_key    = ctx[LAST].sym_key;
        updated.position   = view.position;
        updated.open_buys  = view.open_buys;
        updated.open_sells = view.open_sells;
        updated_long       = view.worst_long;
        updated_short      = view.worst_short;
      end
    end

    always_comb begin
      pair_write.we          = active[LAST] & (view.hit | (allocate & commit));
      pair_write.bank        = view.hit ? view.bank : free_bank;
      pair_write.way         = view.hit ? view.way : free_way;
      pair_write.bucket      = pair_write.bank ? ctx[LAST].pair1 : ctx[LAST].pair0;
      pair_write.entry       = updated;
      pair_write.worst_long  = updated_long;
      pair_write.worst_short = updated_short;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_write.we <= 1'b0;
      end else begin
        last_write.we <= pair_write.we;
      end
    end

    always_ff @(posedge clk) begin
      last_write.bank        <= pair_write.bank;
      last_write.bucket      <= pair_write.bucket;
      last_write.way         <= pair_write.way;
      last_write.entry       <= pair_write.entry;
      last_write.worst_long  <= pair_write.worst_long;
      last_write.worst_short <= pair_write.worst_short;
    end

    assign pair_we = pair_write.we;
    assign pair_freed = ~updated.valid;
    assign pair_empty       = (updated.position == '0) & (updated.open_buys == '0) &
        (updated.open_sells == '0);
    assign pair_target_free = view.free[pair_write.bank][pair_write.way];
    assign pair_hit_free = view.hit & view.free[view.bank][view.way];

    assign pair_found = view.hit;
    assign pair_position = view.position;
    assign pair_open_buys = view.open_buys;
    assign pair_open_sells = view.open_sells;
    assign load_ok = view.hit | any_free;

  end else begin : g_no_pair

    assign pair_we          = 1'b0;
    assign pair_freed       = 1'b0;
    assign pair_empty       = 1'b1;
    assign pair_target_free = 1'b0;
    assign pair_hit_free    = 1'b0;

    assign long_fail        = 1'b0;
    assign short_fail       = 1'b0;
    assign pair_full        = 1'b0;
    assign pair_found       = 1'b0;
    assign pair_position    = '0;
    assign pair_open_buys   = '0;
    assign pair_open_sells  = '0;
    assign load_ok          = 1'b0;

  end

endmodule
