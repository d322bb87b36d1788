// =============================================================================
// pbr_throttle_checker.sv : GCRA result and TAT update assertions
// =============================================================================

module pbr_throttle_checker
  import pbr_pkg::*;
#(
    parameter int unsigned BUCKETS = 4,
    parameter int unsigned SHIFT_W = 7
) (
    input logic clk,
    input logic rst_n,

    // Parameters and cost of the op in c7
    input logic                  session_ok,
    input logic                  account_ok,
    input logic                  session_message_enable,
    input logic                  session_notional_enable,
    input logic [          31:0] session_interval,
    input logic [          31:0] session_message_tolerance,
    input logic [   SHIFT_W-1:0] session_shift,
    input logic [          31:0] session_notional_tolerance,
    input logic                  account_message_enable,
    input logic                  account_notional_enable,
    input logic [          31:0] account_interval,
    input logic [          31:0] account_message_tolerance,
    input logic [   SHIFT_W-1:0] account_shift,
    input logic [          31:0] account_notional_tolerance,
    input logic [NOTIONAL_W-1:0] cost,

    // Op in c8
    input logic                                active,
    input logic                                check,
    input logic                                commit,
    input logic      [ TIME_W-1:0]             now,
    input logic      [BUCKETS-1:0][TIME_W-1:0] tat,
    input logic      [BUCKETS-1:0]             pass,
    input logic      [BUCKETS-1:0][TIME_W-1:0] next_tat,
    input rate_map_t                           rate_fail,

    // Session TAT flops and their late write
    input logic [          1:0][TIME_W-1:0] session_tat    [N_SESSIONS],
    input logic                             last_session_we,
    input logic [SESSION_W-1:0]             last_session
);

  // ---------------------------------------------------------------------------
  // Reference GCRA in wide arithmetic
  // ---------------------------------------------------------------------------
  localparam int unsigned EXACT_W = NOTIONAL_W + TIME_W + 2;

  typedef logic [EXACT_W-1:0] exact_t;

  logic   [BUCKETS-1:0] enable_c7;
  exact_t [BUCKETS-1:0] cost_c7;
  exact_t [BUCKETS-1:0] tolerance_c7;

  always_comb begin
    enable_c7[0]    = session_ok & session_message_enable;
    enable_c7[1]    = session_ok & session_notional_enable;
    enable_c7[2]    = account_ok & account_message_enable;
    enable_c7[3]    = account_ok & account_notional_enable;
    cost_c7[0]      = exact_t'(session_interval);
    cost_c7[1]      = exact_t'(cost) >> session_shift;
    cost_c7[2]      = exact_t'(account_interval);
    cost_c7[3]      = exact_t'(cost) >> account_shift;
    tolerance_c7[0] = exact_t'(session_message_tolerance);
    tolerance_c7[1] = exact_t'(session_notional_tolerance);
    tolerance_c7[2] = exact_t'(account_message_tolerance);
    tolerance_c7[3] = exact_t'(account_notional_tolerance);
  end

  logic   [BUCKETS-1:0] enable_c8;
  exact_t [BUCKETS-1:0] cost_c8;
  exact_t [BUCKETS-1:0] tolerance_c8;

  always_ff @(posedge clk) begin
    enable_c8    <= enable_c7;
    cost_c8      <= cost_c7;
    tolerance_c8 <= tolerance_c7;
  end

  logic   [BUCKETS-1:0]             expected_pass;
  exact_t [BUCKETS-1:0]             later;
  logic   [BUCKETS-1:0][TIME_W-1:0] expected_tat;

  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      later[b] = (tat[b] > now) ? exact_t'(tat[b]) : exact_t'(now);
      expected_pass[b] = !enable_c8[b] || (later[b] + cost_c8[b] - exact_t'(now) <= tolerance_c8[b]);
      expected_tat[b] = TIME_W'(later[b] + cost_c8[b]);
    end
  end

  // ---------------------------------------------------------------------------
  // Results and updates in c8
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BUCKETS; b++) begin : g_bucket
    a_pass :
    assert property (@(posedge clk) disable iff (!rst_n)
        active && check |-> pass[b] == expected_pass[b]);

    // Checker bucket order is that of the audit field
    a_rate_fail :
    assert property (@(posedge clk) disable iff (!rst_n)
        rate_fail[b] == (active && check && !expected_pass[b]));

    a_changed_on_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
        next_tat[b] != tat[b] |-> active && check && commit && enable_c8[b]);

    a_advance :
    assert property (@(posedge clk) disable iff (!rst_n)
        active && check && commit && enable_c8[b] |-> next_tat[b] == expected_tat[b]);
  end

  // ---------------------------------------------------------------------------
  // Session TAT flops
  // ---------------------------------------------------------------------------
  // The previous value is held here rather than taken by $stable, because
  // the lint and coverage simulator refuses $stable on an element of an
  // unpacked array port.
  logic                   armed;
  logic [1:0][TIME_W-1:0] previous[N_SESSIONS];
  logic                   written [N_SESSIONS];

  always_ff @(posedge clk) begin
    armed <= rst_n;
    for (int s = 0; s < N_SESSIONS; s++) begin
      previous[s] <= session_tat[s];
      written[s]  <= last_session_we && 32'(last_session) == s;
    end
  end

  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session
    a_session_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        armed && !written[s] |-> session_tat[s] == previous[s]);
  end

endmodule

bind pbr_throttle pbr_throttle_checker #(
    .BUCKETS(BUCKETS),
    .SHIFT_W(SHIFT_W)
) u_pbr_throttle_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .session_ok                (stage[LAST-1].session_ok),
    .account_ok                (stage[LAST-1].account_ok),
    .session_message_enable    (session_params_q[LAST-1].message_enable),
    .session_notional_enable   (session_params_q[LAST-1].notional_enable),
    .session_interval          (session_params_q[LAST-1].message_interval),
    .session_message_tolerance (session_params_q[LAST-1].message_tolerance),
    .session_shift             (session_params_q[LAST-1].notional_shift),
    .session_notional_tolerance(session_params_q[LAST-1].notional_tolerance),
    .account_message_enable    (account_params_q[LAST-1].message_enable),
    .account_notional_enable   (account_params_q[LAST-1].notional_enable),
    .account_interval          (account_params_q[LAST-1].message_interval),
    .account_message_tolerance (account_params_q[LAST-1].message_tolerance),
    .account_shift             (account_params_q[LAST-1].notional_shift),
    .account_notional_tolerance(account_params_q[LAST-1].notional_tolerance),
    .cost                      (cost.cost),
    .active                    (active[LAST]),
    .check                     (check_q),
    .commit                    (commit),
    .now                       (stage[LAST].now),
    .tat                       (tat),
    .pass                      (pass),
    .next_tat                  (next_tat),
    .rate_fail                 (rate_fail),
    .session_tat               (session_tat),
    .last_session_we           (last_session_we),
    .last_session              (last_session)
);
