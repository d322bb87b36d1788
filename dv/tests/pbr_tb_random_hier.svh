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

  // Firms, traders and accounts killed for the current turn
  int unsigned        killed_firms[$];
  int unsigned        killed_traders[$];
  int unsigned        killed_accounts[$];

  // Levels still owed a directed turn
  int unsigned        directed_levels[$];
  longint unsigned    directed_orders;
  string              level_names[3] = '{"account", "firm", "trader"};

  // Limits leave room for a random number of typical orders above what the
  // level holds, half the time a few and otherwise many, so that every level
  // fails now and then at every build
  localparam longint ORDER_NOTIONAL = 100 * REFERENCE_PRICE;

  // Orders of a directed turn start this long after the last write's
  // response, past the 16 cycles in which either value may govern them
  localparam int unsigned SETTLE_CYCLES = 24;
  localparam longint DECIDE_LIMIT = 20_000;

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

    directed_levels = '{HIER_ACCOUNT, HIER_FIRM, HIER_TRADER};
    directed_levels.shuffle();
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

  // The first turns are directed, one level each
  virtual task random_write();
    level_kills();
    if (directed_levels.size() > 0) directed_turn(directed_levels.pop_front());
    else repeat ($urandom_range(writes_per_turn, 1)) hierarchy_write();
  endtask

  // -------------------------------------------------------------------------
  // Directed turns
  // -------------------------------------------------------------------------
  // Decided, and compared by the scoreboard
  function bit checked(pbr_tb_frame frame);
    return frame.seq >= 0 && env.scoreboard.next_seq > frame.seq;
  endfunction

  task wait_decided(pbr_tb_frame frames[$]);
    longint deadline = env.sys.cycle + DECIDE_LIMIT;
    foreach (frames[k]) while (!checked(frames[k]) && env.sys.cycle < deadline) env.cycles(1);
    foreach (frames[k])
      if (!checked(frames[k]))
        env.control_error($sformatf(
            "random_hier: directed order on port %0d not decided in %0d cycles", frames[k].port,
            DECIDE_LIMIT));
  endtask

  // A new order of the account and trader whose cost is above the limit
  function pbr_tb_frame costly_order(int unsigned account, int unsigned trader, wide_t limit);
    longint price = REFERENCE_PRICE + longint'($urandom_range(120_000)) - 60_000;
    longint quantity = longint'(limit / wide_t'(price)) + longint'($urandom_range(10, 1));
    return order($urandom_range(N_PORTS - 1), $urandom_range(N_SESSIONS - 1), account,
                 $urandom_range(random_symbols - 1), 8'($urandom_range(2)), quantity, price, 0,
                 MSG_NEW, trader);
  endfunction

  // One level of a random account, its firm or a trader has its credit limit
  // set below the cost of every order sent in the turn and its kill set.
  // Both checks then fail at that level whatever the random stream did to
  // its reserved notional. The old limit is put back once the orders are
  // decided, and the kill is cleared with the next turn's kills.
  task directed_turn(int unsigned level);
    int unsigned account = $urandom_range(accounts_used - 1);
    int unsigned trader = random_trader();
    logic [511:0] risk = env.model.latest(TABLE_ACCOUNT_RISK, account);
    int unsigned firm = 32'(risk[32*ACCOUNT_FIRM_WORD+:16]);
    wide_t limit = wide_t'($urandom_range(100)) * REFERENCE_PRICE;
    int unsigned table_id;
    int unsigned index;
    logic [511:0] saved;
    logic [511:0] squeezed;
    pbr_tb_frame frames[$];
    longint unsigned credit_before = env.scoreboard.credit_levels_failed[level];
    longint unsigned kill_before = env.scoreboard.kill_levels_failed[level];

    // Kill and squeeze
    case (level)
      HIER_ACCOUNT: begin
        table_id = TABLE_ACCOUNT_RISK;
        index = account;
        env.set_account_kill(account, 1);
        killed_accounts.push_back(account);
      end
      HIER_FIRM: begin
        table_id = TABLE_FIRM_RISK;
        index = firm;
        env.set_firm_kill(firm, 1);
        killed_firms.push_back(firm);
      end
      default: begin
        table_id = TABLE_TRADER_RISK;
        index = trader;
        env.set_trader_kill(trader, 1);
        killed_traders.push_back(trader);
      end
    endcase
    saved = env.model.latest(table_id, index);
    squeezed = saved;
    squeezed[0+:96] = limit[95:0];
    env.commit_entry(table_id, index, squeezed);
    env.cycles(SETTLE_CYCLES);

    // Costly orders
    repeat ($urandom_range(5, 2)) begin
      frames.push_back(costly_order(account, trader, limit));
      send(frames[$]);
      directed_orders++;
      env.cycles($urandom_range(12));
    end
    if (AUDIT_EN) level_read();
    wait_decided(frames);
    env.commit_entry(table_id, index, saved);
    if (env.scoreboard.credit_levels_failed[level] - credit_before < 64'(frames.size()) ||
        env.scoreboard.kill_levels_failed[level] - kill_before < 64'(frames.size()))
      env.control_error($sformatf(
          "random_hier: %0d directed orders at the %s, credit failed %0d times, kill %0d",
          frames.size(), level_names[level],
          env.scoreboard.credit_levels_failed[level] - credit_before,
          env.scoreboard.kill_levels_failed[level] - kill_before));
  endtask

  // With the traffic over, an account with a live order is moved to another
  // firm. A new order of the account is decided while that order is kept at
  // its old firm, and a cancel confirm then releases it there.
  task moved_turn();
    longint keys[$];
    pbr_tb_order kept;
    pbr_tb_frame frames[$];
    int unsigned account;
    int unsigned firm;
    foreach (env.model.orders[k]) keys.push_back(k);
    if (keys.size() == 0) begin
      env.control_error("random_hier: no live order left to move with its account");
      return;
    end
    kept = env.model.orders[keys[$urandom_range(keys.size() - 1)]];
    account = kept.account;
    firm = (kept.firm + 1 + $urandom_range(firms_used - 2)) % firms_used;
    env.move_account(account, firm);
    moves++;
    env.cycles(SETTLE_CYCLES);

    frames.push_back(order($urandom_range(N_PORTS - 1), $urandom_range(N_SESSIONS - 1), account,
                           $urandom_range(random_symbols - 1), SIDE_BUY, 10, REFERENCE_PRICE, 0,
                           MSG_NEW, random_trader()));
    send(frames[0]);
    wait_decided(frames);
    env.send_report(REPORT_CANCEL_CONFIRM, kept.port, kept.client_order_id);
    env.wait_quiet(64);
  endtask

  // -------------------------------------------------------------------------
  // Reach of the hierarchy paths
  // -------------------------------------------------------------------------
  function bit moves_reached();
    return env.scoreboard.moved_ops[MOVED_RELEASE] > 0 && env.scoreboard.moved_ops[MOVED_NEW] > 0;
  endfunction

  function void hierarchy_reach();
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
    $display("random_hier: %0d orders in directed turns", directed_orders);
    for (int l = 0; l < 3; l++) begin
      if (board.credit_levels_failed[l] == 0)
        env.control_error(
            $sformatf("random_hier: CREDIT never failed at the %s", level_names[l]));
      if (board.kill_levels_failed[l] == 0)
        env.control_error(
            $sformatf("random_hier: no %s kill ever rejected an order", level_names[l]));
    end
    if (firms_used > 1 && !moves_reached())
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

    // Levels whose turn did not come before the traffic ended
    while (directed_levels.size() > 0) directed_turn(directed_levels.pop_front());
    if (firms_used > 1 && !moves_reached()) moved_turn();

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
