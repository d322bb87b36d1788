// =============================================================================
// pbr_throttle.sv : GCRA message and notional rate buckets
// =============================================================================

module pbr_throttle
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage records carry fields that this unit does not read
    /* verilator lint_off UNUSEDSIGNAL */

    // Op at c4
    input logic                 key_valid,
    input cg_key_t              key,
    input logic                 key_control,
    input logic    [TIME_W-1:0] key_now,

    // Reservation at c7
    input cg_cost_t cost,
    /* verilator lint_on UNUSEDSIGNAL */

    // Commit of the op in c8
    input logic commit,

    // Check results and account state seen by the op in c8
    output logic                        message_fail,
    output logic                        notional_fail,
    output rate_map_t                   rate_fail,
    output logic      [1:0][TIME_W-1:0] account_tat,

    pbr_cfg_if.unit cfg
);

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned BUCKETS = 4;
  localparam int unsigned MESSAGE = 0;
  localparam int unsigned NOTIONAL = 1;
  localparam int unsigned BOUND_W = TIME_W + 2;

  // Shadow words of a throttle entry
  localparam int unsigned INTERVAL_WORD = 0;
  localparam int unsigned MESSAGE_TOLERANCE_WORD = 1;
  localparam int unsigned SHIFT_WORD = 2;
  localparam int unsigned NOTIONAL_TOLERANCE_WORD = 3;
  localparam int unsigned ENABLE_WORD = 4;

  // Bucket order in the four-wide arrays below
  localparam int unsigned SESSION_MESSAGE = 0;
  localparam int unsigned SESSION_NOTIONAL = 1;
  localparam int unsigned ACCOUNT_MESSAGE = 2;
  localparam int unsigned ACCOUNT_NOTIONAL = 3;

  typedef struct packed {
    logic               notional_enable;
    logic               message_enable;
    logic [31:0]        notional_tolerance;
    logic [SHIFT_W-1:0] notional_shift;
    logic [31:0]        message_tolerance;
    logic [31:0]        message_interval;
  } params_t;

  localparam int unsigned PARAMS_W = $bits(params_t);
  localparam int unsigned TATS_W = 2 * TIME_W;

  typedef logic [1:0][TIME_W-1:0] tats_t;

  typedef struct packed {
    logic                 active;
    logic                 account_ok;
    logic                 session_ok;
    logic [ACCOUNT_W-1:0] account;
    logic [SESSION_W-1:0] session;
    logic [TIME_W-1:0]    now;
  } stage_t;

  localparam int unsigned FIRST = 4;
  localparam int unsigned LAST = 8;

  // ---------------------------------------------------------------------------
  // Stage records
  // ---------------------------------------------------------------------------
  stage_t stage_in;
  stage_t stage    [FIRST:LAST];
  logic   active   [FIRST:LAST];

  always_comb begin
    stage_in.active     = key_valid & (key.active | key_control);
    stage_in.account_ok = 32'(key.account) < N_ACCOUNTS;
    stage_in.session_ok = 32'(key.session) < N_SESSIONS;
    stage_in.account    = key.account;
    stage_in.session    = key.session;
    stage_in.now        = key_now;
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
  // Account matches against the op in c8
  // ---------------------------------------------------------------------------
  logic account_match [FIRST+1:LAST];
  logic session_match;

  always_ff @(posedge clk) begin
    for (int s = FIRST + 1; s <= LAST; s++) begin
      account_match[s] <= active[s-1] & active[LAST] & (stage[s-1].account == stage[LAST].account);
    end
    session_match <= active[LAST-1] & active[LAST] & (stage[LAST-1].session == stage[LAST].session);
  end

  // ---------------------------------------------------------------------------
  // Config and sweep
  // ---------------------------------------------------------------------------
  params_t                 cfg_params;
  logic                    sweep_account;
  logic    [ACCOUNT_W-1:0] sweep_account_addr;
  logic                    cfg_account_we;

  always_comb begin
    cfg_params.message_interval   = cfg.data[32*INTERVAL_WORD+:32];
    cfg_params.message_tolerance  = cfg.data[32*MESSAGE_TOLERANCE_WORD+:32];
    cfg_params.notional_shift     = cfg.data[32*SHIFT_WORD+:SHIFT_W];
    cfg_params.notional_tolerance = cfg.data[32*NOTIONAL_TOLERANCE_WORD+:32];
    cfg_params.message_enable     = cfg.data[32*ENABLE_WORD];
    cfg_params.notional_enable    = cfg.data[32*ENABLE_WORD+1];
  end

  assign sweep_account = cfg.sweep & (32'(cfg.sweep_addr) < N_ACCOUNTS);
  assign sweep_account_addr = ACCOUNT_W'(cfg.sweep_addr);
  assign cfg_account_we     = cfg.valid & (cfg.table_id == CFG_ACCOUNT_THROTTLE) &
      (cfg.index < N_ACCOUNTS);

  // ---------------------------------------------------------------------------
  // Parameters, sampled at c4
  // ---------------------------------------------------------------------------
  params_t session_params[N_SESSIONS];
  params_t account_params_rdata;
  params_t session_params_q[FIRST+1:LAST-1];
  params_t account_params_q[FIRST+2:LAST-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < N_SESSIONS; i++) session_params[i] <= '0;
    end else if (cfg.valid && cfg.table_id == CFG_SESSION_THROTTLE && cfg.index < N_SESSIONS) begin
      session_params[SESSION_W'(cfg.index)] <= cfg_params;
    end
  end

  pbr_ram_1r1w #(
      .DEPTH(N_ACCOUNTS),
      .WIDTH(PARAMS_W)
  ) u_account_params (
      .clk  (clk),
      .we   (sweep_account | cfg_account_we),
      .waddr(sweep_account ? sweep_account_addr : ACCOUNT_W'(cfg.index)),
      .wdata(sweep_account ? PARAMS_W'(0) : cfg_params),
      .re   (stage[FIRST].active),
      .raddr(stage[FIRST].account),
      .rdata(account_params_rdata)
  );

  always_ff @(posedge clk) begin
    session_params_q[FIRST+1] <= stage[FIRST].session_ok ? session_params[stage[FIRST].session] : '0;
    for (int s = FIRST + 2; s <= LAST - 1; s++) session_params_q[s] <= session_params_q[s-1];
    account_params_q[FIRST+2] <= account_params_rdata;
    account_params_q[LAST-1]  <= account_params_q[FIRST+2];
  end

  // ---------------------------------------------------------------------------
  // Costs and bounds at c7
  // ---------------------------------------------------------------------------
  // Message costs come from the parameters alone, so their bounds are made
  // at c6. Notional costs wait for the cost at c7, and only the reach
  // (now + tolerance) and the decoded shift are made ahead for them.
  //
  // A notional cost above the 32-bit tolerance fails whatever the TAT, so
  // only the low 32 bits of c >> S are formed, and a mask of the bits at
  // 32 + S and above tells when the cost is larger. The saturation to
  // 2^64 - 1 then never reaches the arithmetic.
  localparam int unsigned COST_W = 32;
  localparam int unsigned HIGH_W = BOUND_W - COST_W;
  localparam int unsigned NOW_HIGH_W = TIME_W - COST_W;

  // Tolerances, intervals and costs fit 32 bits. Each sum adds them to the
  // low word of now, and takes the high word from now's high word, its
  // increment or its decrement, all made at c5, as the carry selects.
  logic [    HIGH_W-1:0]                 now_high_q;
  logic [    HIGH_W-1:0]                 now_high_less_q;
  logic [    HIGH_W-1:0]                 now_high_more_c6_q;

  logic [   BUCKETS-1:0][          31:0] tolerance_early;
  logic [   BUCKETS-1:0][    TIME_W-1:0] interval_early;
  logic [   BUCKETS-1:0][   SHIFT_W-1:0] shift_early;
  // Message buckets read no low reach
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   BUCKETS-1:0][    COST_W-1:0] reach_low_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   BUCKETS-1:0][    HIGH_W-1:0] reach_high_q;
  logic [   BUCKETS-1:0][    HIGH_W-1:0] reach_high_less_q;
  logic [NOW_HIGH_W-1:0]                 now_high_more_q;
  logic [   BUCKETS-1:0]                 early_fits_q;
  logic [   BUCKETS-1:0][   BOUND_W-1:0] early_bound_q;
  logic [   BUCKETS-1:0][    TIME_W-1:0] early_now_plus_q;
  logic [   BUCKETS-1:0][NOTIONAL_W-1:0] shift_select_q;
  logic [   BUCKETS-1:0][NOTIONAL_W-1:0] over_mask_q;

  always_comb begin
    tolerance_early[SESSION_MESSAGE]  = session_params_q[LAST-2].message_tolerance;
    tolerance_early[SESSION_NOTIONAL] = session_params_q[LAST-2].notional_tolerance;
    tolerance_early[ACCOUNT_MESSAGE]  = account_params_q[LAST-2].message_tolerance;
    tolerance_early[ACCOUNT_NOTIONAL] = account_params_q[LAST-2].notional_tolerance;
    interval_early                    = '0;
    interval_early[SESSION_MESSAGE]   = TIME_W'(session_params_q[LAST-2].message_interval);
    interval_early[ACCOUNT_MESSAGE]   = TIME_W'(account_params_q[LAST-2].message_interval);
    shift_early                       = '0;
    shift_early[SESSION_NOTIONAL]     = session_params_q[LAST-2].notional_shift;
    shift_early[ACCOUNT_NOTIONAL]     = account_params_q[LAST-2].notional_shift;
  end

  always_ff @(posedge clk) begin
    now_high_q         <= HIGH_W'(stage[FIRST+1].now[TIME_W-1:COST_W]);
    now_high_less_q    <= HIGH_W'(stage[FIRST+1].now[TIME_W-1:COST_W]) - HIGH_W'(1);
    now_high_more_c6_q <= HIGH_W'(stage[FIRST+1].now[TIME_W-1:COST_W]) + HIGH_W'(1);
  end

  // Low words at c6: now + tolerance, and now + tolerance - interval. The
  // latter is only used when the interval fits the tolerance, so it never
  // borrows from the high word.
  logic [BUCKETS-1:0][COST_W:0] reach_low;
  logic [BUCKETS-1:0][COST_W:0] bound_low;
  logic [BUCKETS-1:0][COST_W:0] now_plus_low;

  // The bound's three operands go through one carry-save row into a prefix
  // adder, with the interval inverted and the carry in entering through a
  // low bit set in both operands. Synthesis built the plain three-operand sum
  // as a ripple chain whose carry selects the whole high word, and that chain
  // set the worst path of the layout build.
  localparam int unsigned SAVE_W = COST_W + 2;

  logic [BUCKETS-1:0][SAVE_W-1:0] bound_now;
  logic [BUCKETS-1:0][SAVE_W-1:0] bound_tolerance;
  logic [BUCKETS-1:0][SAVE_W-1:0] bound_interval;
  logic [BUCKETS-1:0][SAVE_W-1:0] bound_save;
  logic [BUCKETS-1:0][SAVE_W-1:0] bound_carry;
  // Only bits COST_W+1 to 1 of each sum are read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BUCKETS-1:0][  SAVE_W:0] bound_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      bound_now[b] = {2'b00, stage[LAST-2].now[COST_W-1:0]};
      bound_tolerance[b] = {2'b00, tolerance_early[b]};
      bound_interval[b] = {2'b11, ~interval_early[b][COST_W-1:0]};
      bound_save[b] = bound_now[b] ^ bound_tolerance[b] ^ bound_interval[b];
      bound_carry[b] = {
        (bound_now[b][SAVE_W-2:0] & bound_tolerance[b][SAVE_W-2:0])
            | (bound_now[b][SAVE_W-2:0] & bound_interval[b][SAVE_W-2:0])
            | (bound_tolerance[b][SAVE_W-2:0] & bound_interval[b][SAVE_W-2:0]),
        1'b0
      };
    end
  end

  // Every carry selects a whole high word, so the sums are formed on prefix
  // adders rather than left to synthesis, which built them as ripple chains
  for (genvar b = 0; b < BUCKETS; b++) begin : g_low_sums
    pbr_prefix_adder #(
        .WIDTH(COST_W + 1)
    ) u_reach_low (
        .a  ({1'b0, stage[LAST-2].now[COST_W-1:0]}),
        .b  ({1'b0, tolerance_early[b]}),
        .sum(reach_low[b])
    );

    pbr_prefix_adder #(
        .WIDTH(COST_W + 1)
    ) u_now_plus_low (
        .a  ({1'b0, stage[LAST-2].now[COST_W-1:0]}),
        .b  ({1'b0, interval_early[b][COST_W-1:0]}),
        .sum(now_plus_low[b])
    );

    pbr_prefix_adder #(
        .WIDTH(SAVE_W + 1)
    ) u_bound_low (
        .a  ({bound_save[b], 1'b1}),
        .b  ({bound_carry[b], 1'b1}),
        .sum(bound_sum[b])
    );

    assign bound_low[b] = bound_sum[b][COST_W+1:1];
  end

  always_ff @(posedge clk) begin
    now_high_more_q <= stage[LAST-2].now[TIME_W-1:COST_W] + 1'b1;
    for (int b = 0; b < BUCKETS; b++) begin
      reach_low_q[b] <= reach_low[b][COST_W-1:0];
      reach_high_q[b] <= reach_low[b][COST_W] ? now_high_more_c6_q : now_high_q;
      reach_high_less_q[b] <= reach_low[b][COST_W] ? now_high_q : now_high_less_q;
      early_fits_q[b] <= interval_early[b] <= TIME_W'(tolerance_early[b]);
      early_bound_q[b] <= {
        bound_low[b][COST_W] ? now_high_more_c6_q : now_high_q, bound_low[b][COST_W-1:0]
      };
      early_now_plus_q[b] <= {
        now_plus_low[b][COST_W] ? now_high_more_c6_q[NOW_HIGH_W-1:0] : now_high_q[NOW_HIGH_W-1:0],
        now_plus_low[b][COST_W-1:0]
      };
      for (int i = 0; i < NOTIONAL_W; i++) begin
        shift_select_q[b][i] <= 32'(shift_early[b]) == i;
        over_mask_q[b][i]    <= i >= 32'(shift_early[b]) + COST_W;
      end
    end
  end

  // Low cost bits of c >> S from the one-hot shift select
  function automatic logic [COST_W-1:0] shifted_cost(input logic [NOTIONAL_W-1:0] notional,
                                                     input logic [NOTIONAL_W-1:0] select);
    logic [COST_W-1:0] result;
    result = '0;
    for (int k = 0; k < NOTIONAL_W; k++) begin
      for (int i = 0; i < COST_W; i++) begin
        if (k + i < NOTIONAL_W) result[i] |= select[k] & notional[k+i];
      end
    end
    return result;
  endfunction

  // Notional bounds and sums on prefix adders, because the cost arrives
  // late. The subtract adds the inverted cost, with the carry in entering
  // through a low bit set in both operands, and a zero top bit catches the
  // carry out. Message buckets have no adders.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BUCKETS-1:0][ COST_W+1:0] low_difference;
  logic [BUCKETS-1:0][   COST_W:0] low_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [BUCKETS-1:0]              enable;
  logic [BUCKETS-1:0][ COST_W-1:0] bucket_cost;
  logic [BUCKETS-1:0]              fits;
  logic [BUCKETS-1:0][BOUND_W-1:0] bound;
  logic [BUCKETS-1:0][ TIME_W-1:0] now_plus_cost;

  always_comb begin
    enable[SESSION_MESSAGE] = session_params_q[LAST-1].message_enable;
    enable[SESSION_NOTIONAL] = session_params_q[LAST-1].notional_enable;
    enable[ACCOUNT_MESSAGE] = account_params_q[LAST-1].message_enable;
    enable[ACCOUNT_NOTIONAL] = account_params_q[LAST-1].notional_enable;
    bucket_cost[SESSION_MESSAGE] = session_params_q[LAST-1].message_interval;
    bucket_cost[ACCOUNT_MESSAGE] = account_params_q[LAST-1].message_interval;
    bucket_cost[SESSION_NOTIONAL] = shifted_cost(cost.cost, shift_select_q[SESSION_NOTIONAL]);
    bucket_cost[ACCOUNT_NOTIONAL] = shifted_cost(cost.cost, shift_select_q[ACCOUNT_NOTIONAL]);
    if (!stage[LAST-1].session_ok) begin
      enable[SESSION_MESSAGE]  = 1'b0;
      enable[SESSION_NOTIONAL] = 1'b0;
    end
    if (!stage[LAST-1].account_ok) begin
      enable[ACCOUNT_MESSAGE]  = 1'b0;
      enable[ACCOUNT_NOTIONAL] = 1'b0;
    end
    fits = early_fits_q;
    bound = early_bound_q;
    now_plus_cost = early_now_plus_q;
    fits[SESSION_NOTIONAL]          = ((cost.cost & over_mask_q[SESSION_NOTIONAL]) == '0) &
        (bucket_cost[SESSION_NOTIONAL] <= session_params_q[LAST-1].notional_tolerance);
    fits[ACCOUNT_NOTIONAL]          = ((cost.cost & over_mask_q[ACCOUNT_NOTIONAL]) == '0) &
        (bucket_cost[ACCOUNT_NOTIONAL] <= account_params_q[LAST-1].notional_tolerance);
    for (int b = 0; b < BUCKETS; b++) begin
      if (b == SESSION_NOTIONAL || b == ACCOUNT_NOTIONAL) begin
        bound[b] = {
          low_difference[b][COST_W+1] ? reach_high_q[b] : reach_high_less_q[b],
          low_difference[b][COST_W:1]
        };
        now_plus_cost[b] = {
          low_sum[b][COST_W] ? now_high_more_q : stage[LAST-1].now[TIME_W-1:COST_W],
          low_sum[b][COST_W-1:0]
        };
      end
    end
  end

  for (genvar b = 0; b < BUCKETS; b++) begin : g_notional
    if (b == SESSION_NOTIONAL || b == ACCOUNT_NOTIONAL) begin : g_adders
      pbr_prefix_adder #(
          .WIDTH(COST_W + 2)
      ) u_bound (
          .a  ({1'b0, reach_low_q[b], 1'b1}),
          .b  ({1'b0, ~bucket_cost[b], 1'b1}),
          .sum(low_difference[b])
      );

      pbr_prefix_adder #(
          .WIDTH(COST_W + 1)
      ) u_now_plus (
          .a  ({1'b0, stage[LAST-1].now[COST_W-1:0]}),
          .b  ({1'b0, bucket_cost[b]}),
          .sum(low_sum[b])
      );
    end else begin : g_none
      assign low_difference[b] = '0;
      assign low_sum[b]        = '0;
    end
  end

  logic                            check_q;
  logic [BUCKETS-1:0]              enable_q;
  logic [BUCKETS-1:0]              fits_q;
  logic [BUCKETS-1:0][BOUND_W-1:0] bound_q;
  logic [BUCKETS-1:0][ COST_W-1:0] cost_q;
  logic [BUCKETS-1:0][ TIME_W-1:0] now_plus_cost_q;

  // The bound is now + tolerance - cost, so TAT <= bound is the GCRA test
  // once the cost alone fits the tolerance.
  always_ff @(posedge clk) begin
    check_q         <= cost.check;
    enable_q        <= enable;
    fits_q          <= fits;
    bound_q         <= bound;
    cost_q          <= bucket_cost;
    now_plus_cost_q <= now_plus_cost;
  end

  // ---------------------------------------------------------------------------
  // Session TATs in flops
  // ---------------------------------------------------------------------------
  tats_t                 session_tat      [N_SESSIONS];
  tats_t                 session_tat_q;
  logic                  session_we;
  tats_t                 session_wdata;
  logic                  last_session_we;
  tats_t                 last_session_tat;
  logic  [SESSION_W-1:0] last_session;

  // Like the account RAM, the flops are written one cycle after the commit,
  // and the c7 read takes the word being written through a bypass.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < N_SESSIONS; i++) session_tat[i] <= '0;
      last_session_we <= 1'b0;
    end else begin
      if (last_session_we) session_tat[last_session] <= last_session_tat;
      last_session_we <= session_we;
    end
  end

  always_ff @(posedge clk) begin
    if (last_session_we && last_session == stage[LAST-1].session) session_tat_q <= last_session_tat;
    else if (stage[LAST-1].session_ok) session_tat_q <= session_tat[stage[LAST-1].session];
    else session_tat_q <= '0;
    last_session_tat <= session_wdata;
    last_session     <= stage[LAST].session;
  end

  // ---------------------------------------------------------------------------
  // Account TATs with forwarding from the last write
  // ---------------------------------------------------------------------------
  tats_t                 account_rdata;
  tats_t                 account_seen     [FIRST+1:LAST-1];
  tats_t                 account_q        [  FIRST+2:LAST];
  logic                  account_we;
  tats_t                 account_wdata;
  logic                  last_account_we;
  tats_t                 last_account_tat;
  logic  [ACCOUNT_W-1:0] last_account;
  logic                  bypass_hit;
  tats_t                 bypass_tat;

  // The RAM is written one cycle after the commit, from the last-write
  // registers, to keep the commit off the macro data pins. A read in that
  // cycle takes the word being written through the bypass instead.
  pbr_ram_1r1w #(
      .DEPTH(N_ACCOUNTS),
      .WIDTH(TATS_W)
  ) u_account_tat (
      .clk  (clk),
      .we   (sweep_account | last_account_we),
      .waddr(sweep_account ? sweep_account_addr : last_account),
      .wdata(sweep_account ? TATS_W'(0) : last_account_tat),
      .re   (stage[FIRST].active),
      .raddr(stage[FIRST].account),
      .rdata(account_rdata)
  );

  always_ff @(posedge clk) begin
    bypass_hit <= last_account_we & (stage[FIRST].account == last_account);
    bypass_tat <= last_account_tat;
  end

  always_comb begin
    for (int s = FIRST + 1; s <= LAST - 1; s++) begin
      if (s == FIRST + 1) account_seen[s] = bypass_hit ? bypass_tat : account_rdata;
      else account_seen[s] = account_q[s];
      if (last_account_we && account_match[s]) account_seen[s] = last_account_tat;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = FIRST + 2; s <= LAST; s++) account_q[s] <= account_seen[s-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_account_we <= 1'b0;
    end else begin
      last_account_we <= account_we;
    end
  end

  always_ff @(posedge clk) begin
    last_account_tat <= account_wdata;
    last_account     <= stage[LAST].account;
  end

  // ---------------------------------------------------------------------------
  // GCRA test and update at c8
  // ---------------------------------------------------------------------------
  // Both candidates of each TAT (the stage value and the last write) are
  // tested and advanced in parallel, and the forwarding select comes last.
  logic [BUCKETS-1:0][TIME_W-1:0] tat_stage;
  logic [BUCKETS-1:0][TIME_W-1:0] tat_last;
  logic [BUCKETS-1:0]             use_last;
  logic [BUCKETS-1:0][TIME_W-1:0] tat;
  logic [BUCKETS-1:0]             pass;
  logic [BUCKETS-1:0][TIME_W-1:0] advanced;
  logic [BUCKETS-1:0][TIME_W-1:0] next_tat;
  logic [BUCKETS-1:0]             update;

  // The advance compares the TAT with now in 16-bit parts, so the late TAT
  // meets a short carry network.
  localparam int unsigned PART_W = 16;
  localparam int unsigned PARTS = TIME_W / PART_W;

  function automatic logic at_most(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic result;
    result = 1'b1;
    for (int p = 0; p < PARTS; p++) begin
      logic less;
      logic equal;
      less   = a[p*PART_W+:PART_W] < b[p*PART_W+:PART_W];
      equal  = a[p*PART_W+:PART_W] == b[p*PART_W+:PART_W];
      result = less | (equal & result);
    end
    return result;
  endfunction

  // A bound at 2^64 or above passes any TAT
  function automatic logic gcra_pass(input logic enable_bit, input logic fits_bit,
                                     input logic past_range, input logic in_bound);
    return ~enable_bit | (fits_bit & (past_range | in_bound));
  endfunction


  always_comb begin
    tat_stage[SESSION_MESSAGE]  = session_tat_q[MESSAGE];
    tat_stage[SESSION_NOTIONAL] = session_tat_q[NOTIONAL];
    tat_stage[ACCOUNT_MESSAGE]  = account_q[LAST][MESSAGE];
    tat_stage[ACCOUNT_NOTIONAL] = account_q[LAST][NOTIONAL];
    tat_last[SESSION_MESSAGE]   = last_session_tat[MESSAGE];
    tat_last[SESSION_NOTIONAL]  = last_session_tat[NOTIONAL];
    tat_last[ACCOUNT_MESSAGE]   = last_account_tat[MESSAGE];
    tat_last[ACCOUNT_NOTIONAL]  = last_account_tat[NOTIONAL];
    use_last[SESSION_MESSAGE]   = last_session_we & session_match;
    use_last[SESSION_NOTIONAL]  = last_session_we & session_match;
    use_last[ACCOUNT_MESSAGE]   = last_account_we & account_match[LAST];
    use_last[ACCOUNT_NOTIONAL]  = last_account_we & account_match[LAST];
  end

  // TAT <= bound is the sign of bound - TAT on a prefix adder, because
  // synthesis built the split compare as ripple chains on the commit path.
  logic [BUCKETS-1:0] in_bound_stage;
  logic [BUCKETS-1:0] in_bound_last;

  for (genvar b = 0; b < BUCKETS; b++) begin : g_in_bound
    for (genvar candidate = 0; candidate < 2; candidate++) begin : g_candidate
      logic [TIME_W-1:0] tat_in;
      // Only the sign is read
      /* verilator lint_off UNUSEDSIGNAL */
      logic [TIME_W+1:0] difference;
      /* verilator lint_on UNUSEDSIGNAL */

      assign tat_in = (candidate == 0) ? tat_stage[b] : tat_last[b];

      pbr_prefix_adder #(
          .WIDTH(TIME_W + 2)
      ) u_compare (
          .a  ({1'b0, bound_q[b][TIME_W-1:0], 1'b1}),
          .b  ({1'b1, ~tat_in, 1'b1}),
          .sum(difference)
      );

      if (candidate == 0) begin : g_stage
        assign in_bound_stage[b] = ~difference[TIME_W+1];
      end else begin : g_last
        assign in_bound_last[b] = ~difference[TIME_W+1];
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      logic pass_stage;
      logic pass_last;
      pass_stage =
          gcra_pass(enable_q[b], fits_q[b], bound_q[b][BOUND_W-1:TIME_W] != '0, in_bound_stage[b]);
      pass_last =
          gcra_pass(enable_q[b], fits_q[b], bound_q[b][BOUND_W-1:TIME_W] != '0, in_bound_last[b]);
      pass[b] = use_last[b] ? pass_last : pass_stage;
    end
  end

  // Costs fit 32 bits, so each advance is a 32-bit add and a select of the
  // incremented high word. The carry out of bit 63 is dropped, and the TAT
  // wraps modulo 2^64.
  logic [BUCKETS-1:0][TIME_W-1:0] next_stage;
  logic [BUCKETS-1:0][TIME_W-1:0] next_last;

  for (genvar b = 0; b < BUCKETS; b++) begin : g_advance
    for (genvar candidate = 0; candidate < 2; candidate++) begin : g_candidate
      logic [    TIME_W-1:0] tat_in;
      logic [      COST_W:0] low;
      // The low bit only carries in
      /* verilator lint_off UNUSEDSIGNAL */
      logic [  NOW_HIGH_W:0] high_more;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [NOW_HIGH_W-1:0] high;
      logic [    TIME_W-1:0] next;

      assign tat_in = (candidate == 0) ? tat_stage[b] : tat_last[b];

      pbr_prefix_adder #(
          .WIDTH(COST_W + 1)
      ) u_low (
          .a  ({1'b0, tat_in[COST_W-1:0]}),
          .b  ({1'b0, cost_q[b]}),
          .sum(low)
      );

      pbr_prefix_adder #(
          .WIDTH(NOW_HIGH_W + 1)
      ) u_high (
          .a  ({tat_in[TIME_W-1:COST_W], 1'b1}),
          .b  ({NOW_HIGH_W'(0), 1'b1}),
          .sum(high_more)
      );

      assign high = low[COST_W] ? high_more[NOW_HIGH_W:1] : tat_in[TIME_W-1:COST_W];
      assign next = at_most(tat_in, stage[LAST].now) ? now_plus_cost_q[b] : {high, low[COST_W-1:0]};

      if (candidate == 0) begin : g_stage
        assign next_stage[b] = next;
      end else begin : g_last
        assign next_last[b] = next;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      tat[b]      = use_last[b] ? tat_last[b] : tat_stage[b];
      advanced[b] = use_last[b] ? next_last[b] : next_stage[b];
    end
  end

  // The commit picks last
  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      update[b]   = active[LAST] & check_q & commit & enable_q[b];
      next_tat[b] = update[b] ? advanced[b] : tat[b];
    end
  end

  assign message_fail = active[LAST] & check_q & ~(pass[SESSION_MESSAGE] & pass[ACCOUNT_MESSAGE]);
  assign notional_fail = active[LAST] & check_q &
      ~(pass[SESSION_NOTIONAL] & pass[ACCOUNT_NOTIONAL]);

  // Buckets behind RATE for the audit record
  always_comb begin
    rate_fail[RATE_SESSION_MESSAGE]  = active[LAST] & check_q & ~pass[SESSION_MESSAGE];
    rate_fail[RATE_SESSION_NOTIONAL] = active[LAST] & check_q & ~pass[SESSION_NOTIONAL];
    rate_fail[RATE_ACCOUNT_MESSAGE]  = active[LAST] & check_q & ~pass[ACCOUNT_MESSAGE];
    rate_fail[RATE_ACCOUNT_NOTIONAL] = active[LAST] & check_q & ~pass[ACCOUNT_NOTIONAL];
  end

  assign session_we = update[SESSION_MESSAGE] | update[SESSION_NOTIONAL];
  assign session_wdata = {next_tat[SESSION_NOTIONAL], next_tat[SESSION_MESSAGE]};
  assign account_we = update[ACCOUNT_MESSAGE] | update[ACCOUNT_NOTIONAL];
  assign account_wdata = {next_tat[ACCOUNT_NOTIONAL], next_tat[ACCOUNT_MESSAGE]};
  assign account_tat = {tat[ACCOUNT_NOTIONAL], tat[ACCOUNT_MESSAGE]};

endmodule
