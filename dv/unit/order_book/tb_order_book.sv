// =============================================================================
// tb_order_book.sv : order book unit testbench
// =============================================================================

module tb_order_book;

  import pbr_pkg::*;
  import book_model_pkg::*;
  import pbr_book_pkg::index_way_t;

  localparam int RING = 16;
  localparam int WATCHDOG = 400000;
  localparam int SHARED_KEYS = 20;
  localparam int PROBE_ROUNDS = 180;
  localparam longint unsigned PRICE_MAX = (PRICE_W == 64) ? 64'h7FFF_FFFF_FFFF_FFFF :
      (64'h1 << (PRICE_W - 1)) - 1;
  localparam longint unsigned QTY_MAX = (64'h1 << QTY_W) - 1;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  pbr_cfg_if cfg ();

  logic                               op_valid;
  op_t                                op;
  logic                               key_valid;
  cg_key_t                            key;
  logic                               cost_valid;
  cg_cost_t                           cost;
  check_map_t                         book_fail;
  logic                               order_found;
  logic          [         3:0][63:0] order_data;
  probe_result_t                      probe_result;
  logic                               commit_valid;
  logic                               commit;
  logic          [ LEVEL_W-1:0]       stp_level;
  logic          [  FIRM_W-1:0]       level_firm;
  logic          [TRADER_W-1:0]       level_trader;

  pbr_order_book dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (op_valid),
      .op          (op),
      .key_valid   (key_valid),
      .key         (key),
      .level_firm  (level_firm),
      .level_trader(level_trader),
      .cost_valid  (cost_valid),
      .cost        (cost),
      .book_fail   (book_fail),
      .order_found (order_found),
      .order_data  (order_data),
      .probe_result(probe_result),
      .commit_valid(commit_valid),
      .commit      (commit),
      .stp_level   (stp_level),
      .cfg         (cfg)
  );

  // ---------------------------------------------------------------------------
  // Issued ops, one slot per cycle
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                    valid;
    op_t                   op;
    cg_key_t               key_seen;
    cg_cost_t              cost_seen;
    bit                    committed;
    // Levels given to the op at c5
    logic [FIRM_W-1:0]     firm;
    logic [TRADER_W-1:0]   trader;
    // Keys that a probe must return
    probe_expect_t         probe_expect;
    // Index place that the committed op filled or freed: bank 0, bank 1,
    // the overflow store, or none
    int                    touched_place;
    logic [BOOK_BKT_W-1:0] touched_bucket;
    bit                    touched_insert;
  } slot_t;

  typedef struct {
    bit  bubble;
    op_t op;
  } item_t;

  slot_t                    ring              [RING];
  item_t                    queue             [   $];
  book_model                model;
  int unsigned              cycle;
  int unsigned              errors;
  int unsigned              seq;
  int unsigned              pass_percent;
  int unsigned              checked;
  int unsigned              tentative_skips;
  int unsigned              held;

  // Coverage counters
  int unsigned              full_seen;
  int unsigned              duplicate_seen;
  int unsigned              overfill_seen;
  int unsigned              removed_seen;
  int unsigned              same_order_gap    [   9];
  int unsigned              same_bucket_gap   [   8];
  int unsigned              level_gap         [   8];
  int unsigned              version_end       [   8];
  int unsigned              pair_gap          [   8];
  int unsigned              probes_seen;
  int unsigned              probe_keys_seen   [   3];
  int unsigned              probe_insert_gap  [   9];
  int unsigned              probe_remove_gap  [   9];
  int unsigned              generated_seen;
  int unsigned              generated_sent;
  int unsigned              generated_unknown;
  int unsigned              generated_pending;

  // Key pools
  logic        [PORT_W-1:0] pool_port         [   $];
  logic        [COID_W-1:0] pool_coid         [   $];
  logic        [ KEY_W-1:0] symbols           [   4];
  logic        [COID_W-1:0] shared_coid       [   $];
  logic        [PORT_W-1:0] shared_port       [   $];

  // Ways a version ends
  localparam int END_ACK_REPLACE = 0;
  localparam int END_ACK_REPLACE_REMOVED = 1;
  localparam int END_REJECT_REPLACE = 2;
  localparam int END_REJECT_NEW = 3;
  localparam int END_CANCEL_CONFIRM = 4;
  localparam int END_FILL = 5;
  localparam int END_OVERFILL = 6;
  localparam int END_BOTH_VERSIONS = 7;
  localparam string END_NAMES[8] = '{
      "a replace ack",
      "a replace ack that removes the order",
      "a replace reject",
      "a new order reject",
      "a cancel confirm",
      "a full fill",
      "an overfill",
      "a removal with a replace pending"
  };

  // ---------------------------------------------------------------------------
  // Op construction
  // ---------------------------------------------------------------------------
  function automatic op_t base_op(input op_kind_e kind, input logic [PORT_W-1:0] port,
                                  input logic [COID_W-1:0] coid);
    op_t o;
    o            = '0;
    o.kind       = kind;
    o.port       = port;
    o.coid       = coid;
    o.hash.book0 = hash_book(1'b0, port, coid);
    o.hash.book1 = hash_book(1'b1, port, coid);
    return o;
  endfunction

  function automatic op_t order_op(
      input op_kind_e kind, input logic [PORT_W-1:0] port, input logic [COID_W-1:0] coid,
      input logic [SESSION_W-1:0] session, input logic [ACCOUNT_W-1:0] account,
      input logic [KEY_W-1:0] sym_key, input side_e side, input longint unsigned qty,
      input longint unsigned price);
    op_t o;
    o            = base_op(kind, port, coid);
    o.session    = session;
    o.account    = account;
    o.sym_key    = sym_key;
    o.side       = side;
    o.qty        = QTY_W'(qty);
    o.price      = PRICE_W'(price);
    o.hash.pair0 = hash_pair(1'b0, account, sym_key);
    o.hash.pair1 = hash_pair(1'b1, account, sym_key);
    return o;
  endfunction

  function automatic op_t report_op(input rpt_kind_e rpt, input logic [PORT_W-1:0] port,
                                    input logic [COID_W-1:0] coid, input longint unsigned qty);
    op_t o;
    o     = base_op(OP_REPORT, port, coid);
    o.rpt = rpt;
    o.qty = QTY_W'(qty);
    return o;
  endfunction

  function automatic op_t read_op(input logic [PORT_W-1:0] port, input logic [COID_W-1:0] coid);
    op_t o;
    o     = base_op(OP_CONTROL, port, coid);
    o.ctl = CTL_READ_ORDER;
    return o;
  endfunction

  function automatic op_t generated_op(input logic [PORT_W-1:0] port,
                                       input logic [COID_W-1:0] coid);
    op_t o;
    o           = base_op(OP_CANCEL, port, coid);
    o.generated = 1'b1;
    return o;
  endfunction

  // Probe of one bucket in both banks, or of the overflow store
  function automatic op_t probe_op(input bit cam, input logic [BOOK_BKT_W-1:0] bucket);
    op_t o;
    o           = '0;
    o.kind      = OP_PROBE;
    o.probe_cam = cam;
    if (!cam) begin
      o.hash.book0 = bucket;
      o.hash.book1 = bucket;
    end
    return o;
  endfunction

  function automatic longint unsigned random_price();
    if ($urandom_range(19) == 0) return PRICE_MAX - longint'($urandom_range(1000));
    return longint'($urandom_range(1 << 20, 1));
  endfunction

  function automatic longint unsigned random_qty();
    if ($urandom_range(19) == 0) return QTY_MAX - longint'($urandom_range(1000));
    return longint'($urandom_range(500, 1));
  endfunction

  function automatic side_e random_side();
    return side_e'($urandom_range(2));
  endfunction

  function automatic op_t random_new(input logic [PORT_W-1:0] port, input logic [COID_W-1:0] coid);
    return order_op(
        OP_NEW,
        port,
        coid,
        SESSION_W'($urandom_range(
            N_SESSIONS - 1
        )),
        ACCOUNT_W'($urandom_range(
            N_ACCOUNTS - 1
        )),
        symbols[$urandom_range(
            3
        )],
        random_side(),
        random_qty(),
        random_price()
    );
  endfunction

  // Cancel or replace that matches the live order, or a stray one
  function automatic op_t follow_op(input op_kind_e kind, input logic [PORT_W-1:0] port,
                                    input logic [COID_W-1:0] coid, input longint unsigned qty,
                                    input longint unsigned price);
    bit  [35:0] id;
    op_t        o;
    id = order_id(port, coid);
    o  = random_new(port, coid);
    if (model.orders.exists(id) && $urandom_range(9) != 0) begin
      o = order_op(
          kind,
          port,
          coid,
          model.orders[id].session,
          model.orders[id].account,
          model.orders[id].sym_key,
          model.orders[id].side,
          qty,
          price
      );
    end
    o.kind  = kind;
    o.qty   = QTY_W'(qty);
    o.price = PRICE_W'(price);
    return o;
  endfunction

  // Fill sized against the order: part, exact rest, or beyond
  function automatic longint unsigned fill_qty(input logic [PORT_W-1:0] port,
                                               input logic [COID_W-1:0] coid);
    bit [35:0] id;
    longint unsigned q;
    id = order_id(port, coid);
    if (!model.orders.exists(id)) return longint'($urandom_range(100, 1));
    q = longint'(book_model::open_qty(model.orders[id]));
    if (q == 0) q = 1;
    case ($urandom_range(
        5
    ))
      0: return q;
      1: return longint'(book_model::open_of(model.orders[id].total, model.orders[id].filled));
      2: return q + longint'($urandom_range(5, 1));
      default: return longint'($urandom_range(q > 1 ? q - 1 : 1, 1));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Level coverage
  // ---------------------------------------------------------------------------
  // Counts each way a version ends and, for a version added four to seven
  // slots ahead, the distance over which its level was forwarded.
  function automatic void level_coverage(input op_t o, input expect_t e);
    order_t order;
    int     way;
    order = model.orders[order_id(o.port, o.coid)];
    way   = -1;
    case (o.rpt)
      RPT_ACK_REPLACE:    way = e.removed ? END_ACK_REPLACE_REMOVED : END_ACK_REPLACE;
      RPT_REJECT_REPLACE: way = END_REJECT_REPLACE;
      RPT_REJECT_NEW:     way = END_REJECT_NEW;
      RPT_CANCEL_CONFIRM: way = END_CANCEL_CONFIRM;
      RPT_FILL:           way = (e.cost.outcome == RPT_OUT_OVERFILL) ? END_OVERFILL : END_FILL;
      default:            ;
    endcase
    if (way >= 0) version_end[way]++;
    if (e.cost.stp.remove_current && e.cost.stp.remove_pending) version_end[END_BOTH_VERSIONS]++;
    for (int d = 4; d <= 7; d++) begin
      if ((e.cost.stp.remove_current && int'(cycle) - order.current_added == d) ||
          (e.cost.stp.remove_pending && int'(cycle) - order.pending_added == d)) begin
        level_gap[d]++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Queue and issue
  // ---------------------------------------------------------------------------
  function automatic void push(input op_t o);
    item_t item;
    item.bubble = 1'b0;
    item.op     = o;
    queue.push_back(item);
  endfunction

  function automatic void bubble(input int count);
    item_t item;
    item.bubble = 1'b1;
    item.op     = '0;
    for (int i = 0; i < count; i++) queue.push_back(item);
  endfunction

  // Ops that the sequencer spaces by order key
  function automatic bit keyed(input op_t o);
    return ((o.kind == OP_NEW || o.kind == OP_CANCEL || o.kind == OP_REPLACE) ||
            (o.kind == OP_REPORT && !o.fail[CHK_MALFORMED]));
  endfunction

  function automatic bit same_order(input op_t a, input op_t b);
    return a.port == b.port && a.coid == b.coid;
  endfunction

  function automatic bit held_back(input op_t o);
    bit receiver;
    receiver = keyed(o) || (o.kind == OP_CONTROL && o.ctl == CTL_READ_ORDER);
    if (!receiver) return 1'b0;
    for (int d = 1; d <= 3; d++) begin
      slot_t s;
      s = ring[(cycle-d)%RING];
      if (cycle >= d && s.valid && keyed(s.op) && same_order(s.op, o)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle: check the outputs and drive the next op
  // ---------------------------------------------------------------------------
  task automatic step();
    @(negedge clk);
    cycle_body();
  endtask

  function automatic void cycle_body();
    slot_t   s4;
    slot_t   s5;
    slot_t   s7;
    slot_t   s8;
    slot_t   ahead;
    expect_t e;
    bit      take;

    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);

    // Level for the op in c8, given whether or not it adds a version
    stp_level = STP_EN ? LEVEL_W'($urandom_range(STP_LEVELS - 1)) : '0;

    // Account and pair at c4
    s4 = ring[(cycle-2)%RING];
    if (key_valid !== (cycle >= 2 && s4.valid)) begin
      $error("cycle %0d: key_valid %b", cycle, key_valid);
      errors++;
    end
    if (cycle >= 2 && s4.valid) ring[(cycle-2)%RING].key_seen = key;
    check_probe(s4, cycle >= 2 && s4.valid && s4.op.kind == OP_PROBE);

    // Levels at c5, standing in for the hierarchy engine: a new order gets
    // a firm and trader of its own, every other op its recorded ones back
    s5           = ring[(cycle-3)%RING];
    level_firm   = FIRM_W'($urandom_range(N_FIRMS - 1));
    level_trader = TRADER_W'($urandom_range(N_TRADERS - 1));
    if (cycle >= 3 && s5.valid && s5.op.kind != OP_NEW) begin
      level_firm   = s5.key_seen.firm;
      level_trader = s5.key_seen.trader;
    end
    if (cycle >= 3 && s5.valid) begin
      ring[(cycle-3)%RING].firm   = level_firm;
      ring[(cycle-3)%RING].trader = level_trader;
    end

    // Reservation and release at c7
    s7 = ring[(cycle-5)%RING];
    if (cost_valid !== (cycle >= 5 && s7.valid)) begin
      $error("cycle %0d: cost_valid %b", cycle, cost_valid);
      errors++;
    end
    if (cycle >= 5 && s7.valid) ring[(cycle-5)%RING].cost_seen = cost;

    // Decision and commit at c8
    s8           = ring[(cycle-6)%RING];
    commit_valid = 1'b0;
    commit       = 1'b0;
    if (cycle >= 6 && s8.valid) begin
      e = model.evaluate(s8.op);
      checked++;

      // An op four slots behind an uncommitted new order of its own key sees
      // that order as live at c4. A report's key is then not compared, and
      // a replace or cancel is compared without its recorded levels.
      ahead = ring[(cycle-10)%RING];
      if (cycle >= 10 && ahead.valid && ahead.op.kind == OP_NEW && same_order(
              ahead.op, s8.op
          ) && !ahead.committed && s8.op.kind inside {OP_REPORT, OP_REPLACE, OP_CANCEL}) begin
        tentative_skips++;
        if (s8.op.kind != OP_REPORT && !s8.op.generated) begin
          s8.key_seen.firm   = '0;
          s8.key_seen.trader = '0;
          e.key.firm         = '0;
          e.key.trader       = '0;
        end else begin
          s8.key_seen = e.key;
        end
      end
      if (s8.key_seen !== e.key) begin
        $error("seq %0d kind %s: key %p expected %p", s8.op.seq, s8.op.kind.name(), s8.key_seen,
               e.key);
        errors++;
      end
      if (s8.op.kind != OP_NEW && (e.key.firm != '0 || e.key.trader != '0)) begin
        int gap;
        gap = int'(cycle) - model.orders[order_id(s8.op.port, s8.op.coid)].created;
        if (gap >= 4 && gap <= 7) pair_gap[gap]++;
      end
      if (s8.cost_seen !== e.cost) begin
        $error("seq %0d kind %s rpt %s: cost %p expected %p", s8.op.seq, s8.op.kind.name(),
               s8.op.rpt.name(), s8.cost_seen, e.cost);
        errors++;
      end
      if ((book_fail & COMMIT_MASK) !== e.fail) begin
        $error("seq %0d kind %s: book_fail %h expected %h", s8.op.seq, s8.op.kind.name(),
               book_fail, e.fail);
        errors++;
      end
      if (order_found !== e.found || (e.found && order_data !== e.data)) begin
        $error("seq %0d: read order %b %h expected %b %h", s8.op.seq, order_found, order_data,
               e.found, e.data);
        errors++;
      end
      if (e.fail[CHK_BOOK_FULL]) full_seen++;
      if (e.fail[CHK_DUPLICATE_ID]) duplicate_seen++;
      if (e.cost.outcome == RPT_OUT_OVERFILL) overfill_seen++;
      if (e.cost.stp.remove_current || e.cost.stp.remove_pending) level_coverage(s8.op, e);

      // Commit rule: clean order with a random exposure pass, applied report
      case (s8.op.kind)
        OP_NEW, OP_REPLACE:
        take = fields_good(s8.op) && e.fail == '0 && ($urandom_range(99) < pass_percent);
        OP_CANCEL: begin
          take = fields_good(s8.op) && e.fail == '0;
          // The verdict also refuses a generated cancel out of scope or room
          if (s8.op.generated) take = take && ($urandom_range(99) < 80);
        end
        OP_REPORT: take = e.applied;
        // Nothing that a probe leaves in the pipeline may change the book
        OP_PROBE: take = 1'(($urandom_range(1)));
        default: take = 1'b0;
      endcase
      if (s8.op.generated) begin
        generated_seen++;
        if (e.fail[CHK_UNKNOWN_ID]) generated_unknown++;
        if (e.fail[CHK_PENDING]) generated_pending++;
        if (take) generated_sent++;
      end
      if (take && s8.op.kind == OP_REPORT && !model.is_live(s8.op.port, s8.op.coid)) take = 0;
      commit_valid                   = 1'b1;
      commit                         = take;
      ring[(cycle-6)%RING].committed = take;
      if (take) begin
        int prior;
        bit [35:0] id;
        bit was_live;
        int place;
        id       = order_id(s8.op.port, s8.op.coid);
        was_live = model.orders.exists(id);
        place    = was_live ? model.orders[id].place : -1;
        prior    = model.live;
        model.apply(s8.op, stp_level, s8.firm, s8.trader, int'(cycle));
        if (model.live < prior) removed_seen++;
        if (was_live != model.orders.exists(id)) begin
          ring[(cycle-6)%RING].touched_insert = !was_live;
          if (!was_live) place = model.orders[id].place;
          ring[(cycle-6)%RING].touched_place = place;
          if (place < 2) begin
            ring[(cycle-6)%RING].touched_bucket = hash_book(1'(place), s8.op.port, s8.op.coid);
          end
        end
      end
    end else if (book_fail !== '0 || order_found !== 1'b0) begin
      $error("cycle %0d: book outputs without an op", cycle);
      errors++;
    end

    // Next op, held while an op on its order is one to three slots ahead
    op_valid = 1'b0;
    op       = '0;
    if (queue.size() > 0) begin
      if (queue[0].bubble) begin
        void'(queue.pop_front());
      end else if (held_back(queue[0].op)) begin
        held++;
      end else begin
        op_valid = 1'b1;
        op       = queue[0].op;
        op.seq   = seq;
        seq++;
        void'(queue.pop_front());
      end
    end
    ring[cycle%RING]               = '{default: '0};
    ring[cycle%RING].valid         = op_valid;
    ring[cycle%RING].op            = op;
    ring[cycle%RING].touched_place = -1;

    // The probe sees every op committed up to its own c2, which is this one's
    if (op_valid && op.kind == OP_PROBE) begin
      ring[cycle%RING].probe_expect = model.probe(op.probe_cam, op.hash.book0);
    end

    // Spacing coverage
    if (op_valid) begin
      for (int d = 1; d <= 8; d++) begin
        slot_t s;
        s = ring[(cycle-d)%RING];
        if (cycle >= d && s.valid && keyed(s.op) && keyed(op)) begin
          if (same_order(s.op, op)) same_order_gap[d]++;
          else if (d <= 7 && s.op.hash.book0 == op.hash.book0) same_bucket_gap[d]++;
        end
      end
    end
    cycle++;
  endfunction

  // ---------------------------------------------------------------------------
  // Probe result at c4 against the model
  // ---------------------------------------------------------------------------
  function automatic void check_probe(input slot_t s, input bit expected);
    probe_expect_t seen;
    if (probe_result.valid !== expected) begin
      $error("cycle %0d: probe result valid %b expected %b", cycle, probe_result.valid, expected);
      errors++;
      return;
    end
    if (!expected) return;
    seen = '{default: '0};
    for (int k = 0; k < PROBE_KEYS; k++) begin
      int group;
      group = (s.op.probe_cam || k < PROBE_KEYS / 2) ? 0 : 1;
      if (probe_result.found[k]) begin
        seen.keys[group][seen.count[group]] =
            order_id(probe_result.keys[k].port, probe_result.keys[k].coid);
        seen.count[group]++;
      end
    end
    probe_sort(seen);
    if (seen != s.probe_expect) begin
      $error("seq %0d: probe of %s %0d returned %p expected %p", s.op.seq,
             s.op.probe_cam ? "the overflow store" : "bucket", s.op.hash.book0, seen,
             s.probe_expect);
      errors++;
    end
    probes_seen++;
    if (s.op.probe_cam) probe_keys_seen[2] += seen.count[0];
    else for (int g = 0; g < 2; g++) probe_keys_seen[g] += seen.count[g];

    // Ops five to eight slots ahead that filled or freed a place the probe reads
    for (int d = 5; d <= 8; d++) begin
      slot_t ahead;
      bit    same;
      ahead = ring[(cycle-2-d)%RING];
      if (cycle < 2 + d || !ahead.valid || ahead.touched_place < 0) continue;
      same = s.op.probe_cam ? ahead.touched_place == 2 :
          (ahead.touched_place < 2 && ahead.touched_bucket == s.op.hash.book0);
      if (same && ahead.touched_insert) probe_insert_gap[d]++;
      if (same && !ahead.touched_insert) probe_remove_gap[d]++;
    end
  endfunction

  task automatic drain(input int keep);
    while (queue.size() > keep) step();
  endtask

  // ---------------------------------------------------------------------------
  // Keys that share both buckets
  // ---------------------------------------------------------------------------
  // The book hash is linear, so keys that differ by a vector of its kernel
  // land in the same two buckets. Port bits join the search when every port
  // value is in range.
  localparam int PORT_BITS = (N_PORTS > 1 && (1 << PORT_W) == N_PORTS) ? PORT_W : 0;
  localparam int SEARCH_W = COID_W + PORT_BITS;

  function automatic void find_shared_keys(input logic [SEARCH_W-1:0] base);
    localparam int VEC_W = 2 * BOOK_BKT_W;
    logic [   VEC_W-1:0] pivot_vector[VEC_W];
    logic [SEARCH_W-1:0] pivot_key   [VEC_W];
    bit                  pivot_used  [VEC_W];
    logic [SEARCH_W-1:0] kernel      [    $];
    logic [   VEC_W-1:0] v;
    logic [SEARCH_W-1:0] c;
    logic [  PORT_W-1:0] port;

    for (int b = 0; b < VEC_W; b++) pivot_used[b] = 0;
    for (int i = 0; i < SEARCH_W; i++) begin
      c    = SEARCH_W'(1) << i;
      port = PORT_W'(c >> COID_W);
      v    = {hash_book(1'b1, port, c[COID_W-1:0]), hash_book(1'b0, port, c[COID_W-1:0])};
      for (int b = VEC_W - 1; b >= 0; b--) begin
        if (v[b]) begin
          if (pivot_used[b]) begin
            v = v ^ pivot_vector[b];
            c = c ^ pivot_key[b];
          end else begin
            pivot_used[b] = 1;
            pivot_vector[b] = v;
            pivot_key[b] = c;
            break;
          end
        end
      end
      if (v == '0) kernel.push_back(c);
    end

    shared_port.delete();
    shared_coid.delete();
    for (int n = 0; n < SHARED_KEYS && n < (1 << kernel.size()); n++) begin
      c = base;
      for (int k = 0; k < kernel.size(); k++) if (n[k]) c = c ^ kernel[k];
      shared_port.push_back(PORT_W'(c >> COID_W));
      shared_coid.push_back(c[COID_W-1:0]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  function automatic op_t random_op(input logic [PORT_W-1:0] port, input logic [COID_W-1:0] coid);
    int  r;
    op_t o;
    r = $urandom_range(99);
    if (r < 25) begin
      o = random_new(port, coid);
    end else if (r < 33) begin
      o = follow_op(OP_CANCEL, port, coid, random_qty(), random_price());
    end else if (r < 48) begin
      o = follow_op(OP_REPLACE, port, coid, random_qty(), random_price());
    end else if (r < 88) begin
      rpt_kind_e kinds[10] = '{
          RPT_FILL,
          RPT_FILL,
          RPT_FILL,
          RPT_FILL,
          RPT_ACK_NEW,
          RPT_ACK_REPLACE,
          RPT_REJECT_REPLACE,
          RPT_REJECT_NEW,
          RPT_CANCEL_CONFIRM,
          RPT_REJECT_CANCEL
      };
      rpt_kind_e kind;
      kind = kinds[$urandom_range(9)];
      o    = report_op(kind, port, coid, (kind == RPT_FILL) ? fill_qty(port, coid) : 0);
    end else if (r < 93) begin
      o = read_op(port, coid);
    end else if (r < 96) begin
      o = follow_op(op_kind_e'($urandom_range(3, 1)), port, coid, random_qty(), random_price());
      o.fail[CHK_BAD_QUANTITY] = 1'b1;
    end else if (r < 98) begin
      o      = random_new(port, coid);
      o.kind = OP_MALFORMED;
      o.fail = 32'h1;
    end else begin
      o      = report_op(RPT_FILL, port, coid, 1);
      o.fail = 32'h1;
    end
    return o;
  endfunction

  task automatic phase_random(input int ops);
    pass_percent = 80;
    for (int i = 0; i < ops; i++) begin
      int k;
      k = $urandom_range(pool_coid.size() - 1);
      push(random_op(pool_port[k], pool_coid[k]));
      if ($urandom_range(7) == 0) bubble($urandom_range(3));
      drain(2);
    end
  endtask

  // Random traffic with walker probes and generated cancels among it
  task automatic phase_walk(input int ops);
    pass_percent = 80;
    for (int i = 0; i < ops; i++) begin
      int k;
      int r;
      k = $urandom_range(pool_coid.size() - 1);
      r = $urandom_range(99);
      if (r < 8) push(probe_op(1'b0, hash_book(1'b0, pool_port[k], pool_coid[k])));
      else if (r < 16) push(probe_op(1'b0, hash_book(1'b1, pool_port[k], pool_coid[k])));
      else if (r < 18) push(probe_op(1'b1, '0));
      else if (r < 33) push(generated_op(pool_port[k], pool_coid[k]));
      else push(random_op(pool_port[k], pool_coid[k]));
      if ($urandom_range(7) == 0) bubble($urandom_range(3));
      drain(2);
    end
  endtask

  // A change of one bucket pair or the overflow store, then probes of all
  // three one to eleven slots behind it
  task automatic phase_probe_window(input int rounds);
    pass_percent = 100;
    find_shared_keys(SEARCH_W'({$urandom, $urandom}));
    if (shared_coid.size() < 17) begin
      $error("only %0d keys share one bucket pair", shared_coid.size());
      errors++;
      return;
    end
    for (int r = 0; r < rounds; r++) begin
      logic [COID_W-1:0] coid;
      logic [PORT_W-1:0] port;
      int k;
      k    = $urandom_range(shared_coid.size() - 1);
      coid = shared_coid[k];
      port = shared_port[k];
      if (model.is_live(port, coid)) begin
        case ($urandom_range(
            3
        ))
          0: push(generated_op(port, coid));
          1: push(report_op(RPT_FILL, port, coid, fill_qty(port, coid)));
          default: push(report_op(RPT_CANCEL_CONFIRM, port, coid, 0));
        endcase
      end else begin
        push(random_new(port, coid));
      end
      bubble(r % 9);
      push(probe_op(1'b0, hash_book(1'b0, port, coid)));
      push(probe_op(1'b0, hash_book(1'b1, port, coid)));
      push(probe_op(1'b1, '0));
      drain(0);
      repeat (10) step();
    end
  endtask

  // Insert, remove and reuse on one pair of buckets at every distance
  task automatic phase_collide(input int ops);
    pass_percent = 100;
    find_shared_keys(SEARCH_W'({$urandom, $urandom}));
    if (shared_coid.size() < 17) begin
      $error("only %0d keys share one bucket pair", shared_coid.size());
      errors++;
      return;
    end
    for (int i = 0; i < 17; i++) push(random_new(shared_port[i], shared_coid[i]));
    drain(0);
    for (int i = 0; i < ops; i++) begin
      logic [COID_W-1:0] coid;
      logic [PORT_W-1:0] port;
      int k;
      int r;
      k    = $urandom_range(shared_coid.size() - 1);
      coid = shared_coid[k];
      port = shared_port[k];
      r    = $urandom_range(9);
      if (r < 4) push(random_new(port, coid));
      else if (r < 6) push(report_op(RPT_CANCEL_CONFIRM, port, coid, 0));
      else if (r < 8) push(report_op(RPT_FILL, port, coid, fill_qty(port, coid)));
      else if (r < 9) push(read_op(port, coid));
      else push(follow_op(OP_CANCEL, port, coid, 1, 1));
      bubble($urandom_range(7));
      drain(1);
    end
    drain(0);
  endtask

  // Fill against replace, in both orders, on orders four to eight slots apart
  task automatic phase_race(input int rounds);
    pass_percent = 100;
    for (int r = 0; r < rounds; r++) begin
      logic [COID_W-1:0] coid[4];
      longint unsigned total;
      for (int k = 0; k < 4; k++) coid[k] = COID_W'($urandom) | 32'h8000_0000;
      for (int k = 0; k < 4; k++) begin
        op_t o;
        total = longint'($urandom_range(200, 20));
        o     = random_new('0, coid[k]);
        o.qty = QTY_W'(total);
        push(o);
      end
      bubble($urandom_range(4));
      for (int k = 0; k < 4; k++) begin
        longint unsigned new_total;
        new_total = ($urandom_range(1)) ? longint'($urandom_range(15, 1)) :
            longint'($urandom_range(400, 100));
        push(follow_op(OP_REPLACE, '0, coid[k], new_total, random_price()));
      end
      bubble($urandom_range(4));
      for (int pass = 0; pass < 3; pass++) begin
        for (int k = 0; k < 4; k++) begin
          case ($urandom_range(
              5
          ))
            0: push(report_op(RPT_ACK_REPLACE, '0, coid[k], 0));
            1: push(report_op(RPT_REJECT_REPLACE, '0, coid[k], 0));
            2: push(read_op('0, coid[k]));
            default: push(report_op(RPT_FILL, '0, coid[k], longint'($urandom_range(40, 1))));
          endcase
        end
        bubble($urandom_range(4));
      end
      for (int k = 0; k < 4; k++) push(report_op(RPT_FILL, '0, coid[k], fill_qty('0, coid[k])));
      drain(4);
      for (int k = 0; k < 4; k++) push(report_op(RPT_CANCEL_CONFIRM, '0, coid[k], 0));
      drain(0);
    end
  endtask

  // Every way a version ends, each op four to seven slots behind the op
  // ahead of it on the same order
  function automatic void push_after(input int distance, input op_t o);
    bubble(distance - 1);
    push(o);
  endfunction

  task automatic phase_levels();
    pass_percent = 100;
    for (int d = 4; d <= 7; d++) begin
      for (int c = 0; c < 8; c++) begin
        logic [COID_W-1:0] coid;
        op_t               first;
        op_t               replace;
        coid          = COID_W'(32'h2000_0000 + d * 16 + c);
        first         = random_new('0, coid);
        first.qty     = QTY_W'(100);
        first.price   = PRICE_W'(1000 + c);
        replace       = first;
        replace.kind  = OP_REPLACE;
        replace.qty   = QTY_W'((c == 7) ? 50 : 150);
        replace.price = PRICE_W'(2000 + c);
        push(first);

        // Ending ops of each case
        case (c)
          0: push_after(d, report_op(RPT_CANCEL_CONFIRM, '0, coid, 0));
          1: push_after(d, report_op(RPT_REJECT_NEW, '0, coid, 0));
          2: push_after(d, report_op(RPT_FILL, '0, coid, 100));
          3: push_after(d, report_op(RPT_FILL, '0, coid, 130));
          4: begin
            push_after(d, replace);
            push_after(d, report_op(RPT_ACK_REPLACE, '0, coid, 0));
            push_after(d, report_op(RPT_CANCEL_CONFIRM, '0, coid, 0));
          end
          5: begin
            push_after(d, replace);
            push_after(d, report_op(RPT_REJECT_REPLACE, '0, coid, 0));
            push_after(d, report_op(RPT_FILL, '0, coid, 100));
          end
          6: begin
            push_after(d, replace);
            push_after(d, follow_op(OP_CANCEL, '0, coid, 1, 1));
            push_after(d, report_op(RPT_CANCEL_CONFIRM, '0, coid, 0));
          end
          default: begin
            push_after(d, report_op(RPT_FILL, '0, coid, 60));
            push_after(d, replace);
            push_after(d, report_op(RPT_ACK_REPLACE, '0, coid, 0));
          end
        endcase
        drain(0);
        repeat (8) step();
      end
    end
  endtask

  // Fill the book, overflow it, empty it by fills and fill it again
  task automatic phase_full();
    int unsigned full_before;
    pass_percent = 100;
    drain(0);
    repeat (12) step();

    // Start from an empty book
    foreach (model.orders[id]) begin
      push(report_op(RPT_CANCEL_CONFIRM, PORT_W'(id[35:32]), id[31:0], 0));
    end
    drain(0);
    repeat (12) step();

    for (int i = 0; i < N_ORDERS; i++) begin
      push(random_new('0, COID_W'(32'h4000_0000 + i)));
      drain(8);
    end
    drain(0);
    repeat (12) step();
    full_before = full_seen;
    push(random_new('0, 32'h7FFF_FFFF));
    drain(0);
    repeat (12) step();
    if (full_seen != full_before + 1) begin
      $error("new order on a full book was not rejected as full");
      errors++;
    end
    for (int i = 0; i < N_ORDERS; i++) begin
      bit [35:0] id;
      id = order_id('0, COID_W'(32'h4000_0000 + i));
      if (model.orders.exists(id)) begin
        push(report_op(RPT_FILL, '0, COID_W'(32'h4000_0000 + i), longint'(model.orders[id].total)));
      end
      drain(8);
    end
    drain(0);
    repeat (12) step();
    if (model.live != 0) begin
      $error("%0d orders left after every order filled", model.live);
      errors++;
    end
    full_before = full_seen;
    for (int i = 0; i < N_ORDERS; i++) begin
      push(random_new('0, COID_W'(32'h5000_0000 + i)));
      drain(8);
    end
    drain(0);
    repeat (12) step();
    if (full_seen != full_before || model.live != N_ORDERS) begin
      $error("refill of an emptied book: %0d rejected full, %0d live", full_seen - full_before,
             model.live);
      errors++;
    end

    // Probes and generated cancels on the full book
    for (int i = 0; i < 32; i++) begin
      logic [COID_W-1:0] coid;
      coid = COID_W'(32'h5000_0000 + $urandom_range(N_ORDERS - 1));
      push(probe_op(1'b0, hash_book(1'(i % 2), '0, coid)));
      if (i % 8 == 0) push(probe_op(1'b1, '0));
      push(generated_op('0, coid));
      drain(4);
    end
    drain(0);
    repeat (12) step();

    // On the full book, a removal and a new order one to eight slots behind
    // it, which must get the freed slot
    full_before = full_seen;
    for (int i = 0; i < 64; i++) begin
      logic [COID_W-1:0] coid;
      coid = COID_W'(32'h5000_0000 + i);
      push(report_op(RPT_CANCEL_CONFIRM, '0, coid, 0));
      bubble(i % 8);
      push(random_new('0, COID_W'(32'h6000_0000 + i)));
      drain(0);
    end
    drain(0);
    repeat (12) step();
    if (full_seen != full_before || model.live != N_ORDERS) begin
      $error("new orders behind removals on a full book: %0d rejected full, %0d live",
             full_seen - full_before, model.live);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Index occupancy against the model
  // ---------------------------------------------------------------------------
  function automatic logic way_valid(int bank, int way, int bucket);
    index_way_t entry;
    case (bank * 4 + way)
      0: entry = dut.g_bank[0].g_way[0].u_way.g_flops.mem[bucket];
      1: entry = dut.g_bank[0].g_way[1].u_way.g_flops.mem[bucket];
      2: entry = dut.g_bank[0].g_way[2].u_way.g_flops.mem[bucket];
      3: entry = dut.g_bank[0].g_way[3].u_way.g_flops.mem[bucket];
      4: entry = dut.g_bank[1].g_way[0].u_way.g_flops.mem[bucket];
      5: entry = dut.g_bank[1].g_way[1].u_way.g_flops.mem[bucket];
      6: entry = dut.g_bank[1].g_way[2].u_way.g_flops.mem[bucket];
      default: entry = dut.g_bank[1].g_way[3].u_way.g_flops.mem[bucket];
    endcase
    return entry.valid;
  endfunction

  // Run when no op is in flight
  task automatic check_occupancy(input string phase);
    int mismatches;
    int store;
    mismatches = 0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int bucket = 0; bucket < BOOK_BUCKETS; bucket++) begin
        int count;
        count = 0;
        for (int way = 0; way < 4; way++) count += int'(way_valid(bank, way, bucket));
        if (count != model.bucket_count(bank, bucket)) mismatches++;
      end
    end
    store = $countones(dut.cam_valid);
    if (mismatches != 0 || store != model.store_count) begin
      $error("%s: %0d buckets and an overflow store of %0d differ from the model (%0d)", phase,
             mismatches, store, model.store_count);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset and init sweep, dropping every op in flight
  // ---------------------------------------------------------------------------
  task automatic reset_and_sweep();
    rst_n          = 1'b0;
    op_valid       = 1'b0;
    op             = '0;
    commit_valid   = 1'b0;
    commit         = 1'b0;
    cfg.sweep      = 1'b0;
    cfg.sweep_addr = '0;
    queue.delete();
    foreach (ring[i]) ring[i] = '{default: '0};
    model = new();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int a = 0; a < SWEEP_DEPTH; a++) begin
      cfg.sweep      = 1'b1;
      cfg.sweep_addr = SWEEP_W'(a);
      @(negedge clk);
    end
    cfg.sweep = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int ops;
    bit full;
    model           = new();
    errors          = 0;
    cycle           = 0;
    seq             = 0;
    checked         = 0;
    held            = 0;
    tentative_skips = 0;
    full_seen       = 0;
    duplicate_seen  = 0;
    overfill_seen   = 0;
    removed_seen    = 0;
    pass_percent    = 80;
    foreach (same_order_gap[i]) same_order_gap[i] = 0;
    foreach (same_bucket_gap[i]) same_bucket_gap[i] = 0;
    foreach (level_gap[i]) level_gap[i] = 0;
    foreach (version_end[i]) version_end[i] = 0;
    foreach (pair_gap[i]) pair_gap[i] = 0;
    foreach (probe_insert_gap[i]) probe_insert_gap[i] = 0;
    foreach (probe_remove_gap[i]) probe_remove_gap[i] = 0;
    foreach (probe_keys_seen[i]) probe_keys_seen[i] = 0;
    probes_seen       = 0;
    generated_seen    = 0;
    generated_sent    = 0;
    generated_unknown = 0;
    generated_pending = 0;
    stp_level         = '0;
    level_firm        = '0;
    level_trader      = '0;
    foreach (ring[i]) ring[i] = '{default: '0};
    if (!$value$plusargs("ops=%d", ops)) ops = 4000;
    full = $test$plusargs("full");

    for (int i = 0; i < 4; i++) symbols[i] = {$urandom, $urandom};
    for (int i = 0; i < 40; i++) begin
      pool_port.push_back(PORT_W'($urandom_range(N_PORTS - 1)));
      pool_coid.push_back(COID_W'($urandom_range(15)));
    end

    cfg.valid    = 1'b0;
    cfg.table_id = CFG_NONE;
    cfg.index    = '0;
    cfg.data     = '0;
    reset_and_sweep();
    repeat (8) step();

    phase_random(ops);
    drain(0);
    repeat (12) step();
    check_occupancy("random");
    phase_collide(ops / 2);
    repeat (12) step();
    check_occupancy("collide");
    phase_race(ops / 40);
    phase_levels();
    phase_walk(ops / 2);
    drain(0);
    repeat (12) step();
    check_occupancy("walk");
    phase_probe_window(PROBE_ROUNDS);
    check_occupancy("probe window");
    if (full) begin
      phase_full();
      check_occupancy("full");
    end
    phase_random(ops / 4);

    // Reset in mid-traffic with probes in flight, then an op in the first
    // cycle after the sweep and probes of the swept index behind it
    for (int i = 0; i < 20; i++) begin
      if (i % 4 == 3) push(probe_op(1'b0, hash_book(1'b0, pool_port[i], pool_coid[i])));
      else push(random_op(pool_port[i], pool_coid[i]));
    end
    drain(12);
    reset_and_sweep();
    push(random_new(pool_port[0], pool_coid[0]));
    cycle_body();
    if (!op_valid) begin
      $error("no op in the first cycle after the sweep");
      errors++;
    end
    push(probe_op(1'b0, hash_book(1'b0, pool_port[0], pool_coid[0])));
    push(probe_op(1'b1, '0));
    phase_random(ops / 4);
    drain(0);
    repeat (12) step();
    check_occupancy("reset");

    // Coverage of the forwarding window
    for (int d = 4; d <= 8; d++) begin
      if (same_order_gap[d] == 0) begin
        $error("no ops on one order %0d slots apart", d);
        errors++;
      end
    end
    for (int d = 1; d <= 7; d++) begin
      if (same_bucket_gap[d] == 0) begin
        $error("no ops on one bucket %0d slots apart", d);
        errors++;
      end
    end
    for (int d = 4; d <= 7; d++) begin
      if (pair_gap[d] == 0) begin
        $error("no recorded firm and trader carried %0d slots after the new order", d);
        errors++;
      end
    end
    if (STP_EN) begin
      for (int d = 4; d <= 7; d++) begin
        if (level_gap[d] == 0) begin
          $error("no version removed %0d slots after it was added", d);
          errors++;
        end
      end
      foreach (version_end[k]) begin
        if (version_end[k] == 0) begin
          $error("no version ended by %s", END_NAMES[k]);
          errors++;
        end
      end
    end
    for (int d = 5; d <= 8; d++) begin
      if (probe_insert_gap[d] == 0 || probe_remove_gap[d] == 0) begin
        $error("no probe %0d slots behind an insert (%0d) or a removal (%0d) on its place", d,
               probe_insert_gap[d], probe_remove_gap[d]);
        errors++;
      end
    end
    if (probe_keys_seen[0] == 0 || probe_keys_seen[1] == 0 || probe_keys_seen[2] == 0) begin
      $error("probes returned no key from bank 0 (%0d), bank 1 (%0d) or the overflow store (%0d)",
             probe_keys_seen[0], probe_keys_seen[1], probe_keys_seen[2]);
      errors++;
    end
    if (generated_sent == 0 || generated_unknown == 0 || generated_pending == 0) begin
      $error("missed a generated cancel case: sent %0d unknown %0d pending %0d", generated_sent,
             generated_unknown, generated_pending);
      errors++;
    end
    if (full_seen == 0 || duplicate_seen == 0 || overfill_seen == 0 || removed_seen == 0) begin
      $error("missed a case: full %0d duplicate %0d overfill %0d removed %0d", full_seen,
             duplicate_seen, overfill_seen, removed_seen);
      errors++;
    end

    $display(
        "ops %0d, held %0d, untested keys %0d, full %0d, duplicate %0d, overfill %0d, removed %0d",
        checked, held, tentative_skips, full_seen, duplicate_seen, overfill_seen, removed_seen);
    $display("same order by distance 4-8: %0d %0d %0d %0d %0d", same_order_gap[4],
             same_order_gap[5], same_order_gap[6], same_order_gap[7], same_order_gap[8]);
    $display("recorded levels carried 4-7 slots after the new order: %0d %0d %0d %0d", pair_gap[4],
             pair_gap[5], pair_gap[6], pair_gap[7]);
    $display("levels removed 4-7 slots after their add: %0d %0d %0d %0d", level_gap[4],
             level_gap[5], level_gap[6], level_gap[7]);
    foreach (version_end[k]) $display("versions ended by %s: %0d", END_NAMES[k], version_end[k]);
    $display("probes %0d, keys returned from bank 0 %0d, bank 1 %0d, overflow store %0d",
             probes_seen, probe_keys_seen[0], probe_keys_seen[1], probe_keys_seen[2]);
    $display("probes 5-8 slots behind an insert on their place: %0d %0d %0d %0d",
             probe_insert_gap[5], probe_insert_gap[6], probe_insert_gap[7], probe_insert_gap[8]);
    $display("probes 5-8 slots behind a removal on their place: %0d %0d %0d %0d",
             probe_remove_gap[5], probe_remove_gap[6], probe_remove_gap[7], probe_remove_gap[8]);
    $display("generated cancels %0d: sent %0d, unknown %0d, cancel-pending %0d", generated_seen,
             generated_sent, generated_unknown, generated_pending);
    if (errors == 0) $display("TEST PASSED tb_order_book: %0d ops checked", checked);
    else $display("TEST FAILED tb_order_book: %0d errors", errors);
    $finish;
  end

endmodule
