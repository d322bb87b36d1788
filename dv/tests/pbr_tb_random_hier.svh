// =============================================================================
// pbr_tb_random_hier.svh : random traffic over firms and traders
// =============================================================================

// -----------------------------------------------------------------------------
// random_hier: several firms and traders, accounts moved with live orders,
// firm and trader kills, and limits that fail at every level
// -----------------------------------------------------------------------------
class pbr_tb_test_random_hier extends pbr_tb_test_random;
  int unsigned        firms_used;
  int unsigned        traders[$];
  int unsigned        writes_per_turn = 6;
  pbr_tb_control      reads[$];
  longint unsigned    moves;
  longint unsigned    level_reads;
  longint unsigned    bad_traders;

  // Firms and traders killed in the current turn
  int unsigned        killed_firms[$];
  int unsigned        killed_traders[$];
  int unsigned        killed_accounts[$];

  // Limits leave room for a random number of typical orders above what the
  // level holds, half the time a few and otherwise many, so that every level
  // fails now and then at every build
  localparam longint ORDER_NOTIONAL = 100 * REFERENCE_PRICE;

  function new(pbr_tb_env env);
    super.new(env);
    name = "random_hier";
    orders = 6000;
    write_gap = 450;
    void'($value$plusargs("ORDERS=%d", orders));
    void'($value$plusargs("HIER_WRITES=%d", writes_per_turn));
    firms_used = (N_FIRMS < 4) ? N_FIRMS : 4;

    // Traders at both ends of the range and a few in between
    traders = '{0, 1, 2, 3, N_TRADERS / 2, N_TRADERS - 1};
  endfunction

  function int unsigned random_trader();
    return traders[$urandom_range(traders.size() - 1)];
  endfunction

  function int unsigned random_firm();
    return $urandom_range(firms_used - 1);
  endfunction

  function wide_t headroom();
    int unsigned count = ($urandom_range(1) == 0) ? $urandom_range(20, 2) : $urandom_range(150, 20);
    return wide_t'(count) * ORDER_NOTIONAL;
  endfunction

  function wide_t trader_limit(int unsigned trader);
    return env.model.trader_reserved_of(trader) + headroom();
  endfunction

  function wide_t firm_limit(int unsigned firm);
    return env.model.firm_reserved_of(firm) + headroom();
  endfunction

  function wide_t account_limit(int unsigned account);
    return env.model.reserved_of(account) + headroom();
  endfunction

  // New orders name a trader of the list, or now and then one past the
  // range. Replaces and cancels carry a random trader, which is ignored.
  virtual function pbr_tb_frame random_frame(int unsigned port);
    pbr_tb_frame frame = super.random_frame(port);
    if (frame.malformed()) return frame;
    if (frame.message_type() != MSG_NEW) begin
      frame.set_trader($urandom_range(32'hFFFF));
      return frame;
    end
    if ($urandom_range(59) == 0) begin
      frame.set_trader($urandom_range(32'hFFFF, N_TRADERS));
      bad_traders++;
    end else frame.set_trader(random_trader());
    return frame;
  endfunction

  // -------------------------------------------------------------------------
  // Hierarchy writes under traffic
  // -------------------------------------------------------------------------
  task level_read();
    pbr_tb_control op = new();
    bit trader_read = $urandom_range(1) == 0;
    op.kind = trader_read ? CTL_OP_READ_TRADER : CTL_OP_READ_FIRM;
    op.account = trader_read ? random_trader() : random_firm();
    env.control_arguments(op);
    env.control_launch(op);
    env.control_finish(op);
    reads.push_back(op);
    level_reads++;
  endtask

  // Reads that race reports are placed by their audit records, so without
  // audit the levels are read only once the traffic is over
  task hierarchy_write();
    int unsigned account = $urandom_range(accounts_used - 1);
    int unsigned firm = random_firm();
    int unsigned trader = random_trader();
    case ($urandom_range(9))
      0, 1: begin
        env.move_account(account, firm);
        moves++;
      end
      2: env.set_firm_risk(firm, firm_limit(firm));
      3: env.set_trader_risk(trader, trader_limit(trader));
      4:
      account_risk(account, account_limit(account), 64'($urandom_range(1500, 300)),
                   64'($urandom_range(1500, 300)));
      5, 6: if (AUDIT_EN) level_read();
      default: super.random_write();
    endcase
  endtask

  // Kills of the last turn are cleared, and a firm, a trader and an account
  // may be killed for this one. One turn in six kills an account together
  // with its firm and a trader, so that all three levels reject at once.
  task level_kills();
    while (killed_firms.size() > 0) env.set_firm_kill(killed_firms.pop_front(), 0);
    while (killed_traders.size() > 0) env.set_trader_kill(killed_traders.pop_front(), 0);
    while (killed_accounts.size() > 0) env.set_account_kill(killed_accounts.pop_front(), 0);
    if ($urandom_range(5) == 0) begin
      int unsigned account = $urandom_range(accounts_used - 1);
      logic [511:0] risk = env.model.latest(TABLE_ACCOUNT_RISK, account);
      killed_accounts.push_back(account);
      killed_firms.push_back(32'(risk[32*ACCOUNT_FIRM_WORD+:16]));
      killed_traders.push_back(random_trader());
    end else begin
      if ($urandom_range(2) == 0) killed_firms.push_back(random_firm());
      if ($urandom_range(2) == 0) killed_traders.push_back(random_trader());
      if ($urandom_range(2) == 0) killed_accounts.push_back($urandom_range(accounts_used - 1));
    end
    foreach (killed_firms[k]) env.set_firm_kill(killed_firms[k], 1);
    foreach (killed_traders[k]) env.set_trader_kill(killed_traders[k], 1);
    foreach (killed_accounts[k]) env.set_account_kill(killed_accounts[k], 1);
  endtask

  virtual task random_write();
    level_kills();
    repeat ($urandom_range(writes_per_turn, 1)) hierarchy_write();
  endtask

  // -------------------------------------------------------------------------
  // Reach of the hierarchy paths
  // -------------------------------------------------------------------------
  function void hierarchy_reach();
    string names[3] = '{"account", "firm", "trader"};
    pbr_tb_scoreboard board = env.scoreboard;
    $display("random_hier: credit levels failed %0d %0d %0d, kill levels %0d %0d %0d",
             board.credit_levels_failed[HIER_ACCOUNT], board.credit_levels_failed[HIER_FIRM],
             board.credit_levels_failed[HIER_TRADER], board.kill_levels_failed[HIER_ACCOUNT],
             board.kill_levels_failed[HIER_FIRM], board.kill_levels_failed[HIER_TRADER]);
    $display("random_hier: credit details 1 to 7: %0d %0d %0d %0d %0d %0d %0d",
             board.credit_details[1], board.credit_details[2], board.credit_details[3],
             board.credit_details[4], board.credit_details[5], board.credit_details[6],
             board.credit_details[7]);
    $display("random_hier: kill details 1 to 7: %0d %0d %0d %0d %0d %0d %0d",
             board.kill_details[1], board.kill_details[2], board.kill_details[3],
             board.kill_details[4], board.kill_details[5], board.kill_details[6],
             board.kill_details[7]);
    $display("random_hier: %0d moves, ops kept elsewhere replace %0d cancel %0d release %0d new %0d",
             moves, board.moved_ops[MOVED_REPLACE], board.moved_ops[MOVED_CANCEL],
             board.moved_ops[MOVED_RELEASE], board.moved_ops[MOVED_NEW]);
    $display("random_hier: %0d level reads under traffic, %0d orders with a trader past the range",
             level_reads, bad_traders);
    for (int l = 0; l < 3; l++) begin
      if (board.credit_levels_failed[l] == 0)
        env.control_error($sformatf("random_hier: CREDIT never failed at the %s", names[l]));
      if (board.kill_levels_failed[l] == 0)
        env.control_error($sformatf("random_hier: no %s kill ever rejected an order", names[l]));
    end
    if (firms_used > 1 && (board.moved_ops[MOVED_RELEASE] == 0 || board.moved_ops[MOVED_NEW] == 0))
      env.control_error("random_hier: no release or new order of an account moved with live orders");
    if (AUDIT_EN && level_reads == 0)
      env.control_error("random_hier: no level read under traffic");
  endfunction

  task body();
    for (int t = 0; t < traders.size(); t++)
      env.set_trader_risk(traders[t], trader_limit(traders[t]));
    for (int f = 0; f < firms_used; f++) env.set_firm_risk(f, firm_limit(f));
    for (int a = 0; a < accounts_used; a++) env.move_account(a, a % firms_used);
    super.body();

    // Racing reads are compared once later ops have placed them, so one
    // more order is decided after the last of them
    send_wait(order(0, 0, 0, 0, SIDE_BUY, 10, 2 * REFERENCE_PRICE));
    foreach (reads[k]) env.control_compare(reads[k]);
    foreach (traders[t]) env.check_trader(traders[t]);
    for (int f = 0; f < N_FIRMS; f++) env.check_firm(f);
    hierarchy_reach();
  endtask
endclass

function automatic pbr_tb_test random_hier_test(string name, pbr_tb_env env);
  pbr_tb_test_random_hier test_random_hier;
  if (name != "random_hier") return null;
  test_random_hier = new(env);
  return test_random_hier;
endfunction
