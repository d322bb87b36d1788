// =============================================================================
// book_model_pkg.sv : order book and lifecycle reference model
// =============================================================================

package book_model_pkg;

  import pbr_pkg::*;

  localparam int CAM_ENTRIES = 8;
  localparam int WAYS = 4;

  typedef logic [127:0] wide_t;

  typedef struct {
    logic [SESSION_W-1:0]  session;
    logic [ACCOUNT_W-1:0]  account;
    logic [FIRM_W-1:0]     firm;
    logic [TRADER_W-1:0]   trader;
    logic [KEY_W-1:0]      sym_key;
    side_e                 side;
    logic [PAIR_BKT_W-1:0] pair0;
    logic [PAIR_BKT_W-1:0] pair1;
    wide_t                 price;
    wide_t                 total;
    wide_t                 filled;
    wide_t                 pending_price;
    wide_t                 pending_total;
    bit                    replace_pending;
    bit                    cancel_pending;
    int                    place;            // 0 bank 0, 1 bank 1, 2 overflow store
    logic [LEVEL_W-1:0]    current_level;
    logic [LEVEL_W-1:0]    pending_level;
    int                    current_added;    // cycle of the commit that added the version
    int                    pending_added;
    int                    created;          // cycle of the commit of the new order
  } order_t;

  // What the book must show for one op, against the state ahead of it
  typedef struct {
    cg_key_t          key;
    cg_cost_t         cost;
    check_map_t       fail;
    logic             found;
    logic [3:0][63:0] data;
    bit               applied;
    bit               removed;
  } expect_t;

  // Keys of one probe, sorted: bank 0 and bank 1 of a bucket, or the
  // overflow store in the first group
  typedef struct {
    int        count[2];
    bit [35:0] keys[2][8];
  } probe_expect_t;

  function automatic void probe_sort(ref probe_expect_t result);
    for (int g = 0; g < 2; g++) begin
      for (int i = 1; i < result.count[g]; i++) begin
        for (int j = i; j > 0 && result.keys[g][j-1] > result.keys[g][j]; j--) begin
          bit [35:0] swap;
          swap                = result.keys[g][j];
          result.keys[g][j]   = result.keys[g][j-1];
          result.keys[g][j-1] = swap;
        end
      end
    end
  endfunction

  function automatic bit [35:0] order_id(input logic [PORT_W-1:0] port,
                                         input logic [COID_W-1:0] coid);
    return {4'(port), coid};
  endfunction

  function automatic bit fields_good(input op_t op);
    return op.kind != OP_MALFORMED && (op.fail & (FIELD_MASK | 32'h1)) == 0;
  endfunction

  class book_model;

    order_t orders[bit       [35:0]];
    int     bank_count[int];
    int     store_count;
    int     live;
    int     book_full_count;

    function new();
      store_count     = 0;
      live            = 0;
      book_full_count = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Version arithmetic
    // -------------------------------------------------------------------------
    static function wide_t open_of(input wide_t total, input wide_t filled);
      return (total > filled) ? total - filled : 0;
    endfunction

    static function wide_t reserved(input order_t o);
      wide_t notional_current;
      wide_t notional_pending;
      notional_current = o.price * open_of(o.total, o.filled);
      notional_pending = o.replace_pending ? o.pending_price * open_of(o.pending_total, o.filled) :
          0;
      return (notional_pending > notional_current) ? notional_pending : notional_current;
    endfunction

    static function wide_t open_qty(input order_t o);
      wide_t quantity_current;
      wide_t quantity_pending;
      quantity_current = open_of(o.total, o.filled);
      quantity_pending = o.replace_pending ? open_of(o.pending_total, o.filled) : 0;
      return (quantity_pending > quantity_current) ? quantity_pending : quantity_current;
    endfunction

    // Orders held by one bucket
    function int bucket_count(input int bank, input int bucket);
      int id;
      id = bank * BOOK_BUCKETS + bucket;
      return bank_count.exists(id) ? bank_count[id] : 0;
    endfunction

    function void bucket_add(input int bank, input int bucket, input int delta);
      bank_count[bank*BOOK_BUCKETS+bucket] = bucket_count(bank, bucket) + delta;
    endfunction

    function bit is_live(input logic [PORT_W-1:0] port, input logic [COID_W-1:0] coid);
      return orders.exists(order_id(port, coid));
    endfunction

    function bit book_full(input op_t op);
      if (live >= N_ORDERS) return 1;
      return bucket_count(
          0, int'(op.hash.book0)
      ) == WAYS && bucket_count(
          1, int'(op.hash.book1)
      ) == WAYS && store_count == CAM_ENTRIES;
    endfunction

    // -------------------------------------------------------------------------
    // Live keys held by one bucket in both banks, or by the overflow store
    // -------------------------------------------------------------------------
    function probe_expect_t probe(input bit cam, input logic [BOOK_BKT_W-1:0] bucket);
      probe_expect_t result;
      result = '{default: '0};
      foreach (orders[id]) begin
        logic [PORT_W-1:0] port;
        logic [COID_W-1:0] coid;
        int                group;
        port  = PORT_W'(id[35:32]);
        coid  = id[31:0];
        group = -1;
        if (cam) begin
          if (orders[id].place == 2) group = 0;
        end else if (orders[id].place < 2 && hash_book(
                1'(orders[id].place), port, coid
            ) == bucket) begin
          group = orders[id].place;
        end
        if (group >= 0) begin
          if (result.count[group] < 8) result.keys[group][result.count[group]] = id;
          result.count[group]++;
        end
      end
      probe_sort(result);
      return result;
    endfunction

    // -------------------------------------------------------------------------
    // Report effect: next order state, removal and outcome
    // -------------------------------------------------------------------------
    static function void report_effect(input op_t op, input order_t prior,
                                       output order_t next_order, output bit applied,
                                       output bit removed, output bit overfill);
      wide_t f;
      next_order = prior;
      applied    = 1;
      removed    = 0;
      overfill   = 0;
      f          = wide_t'(op.qty);
      case (op.rpt)
        RPT_ACK_NEW:                        ;
        RPT_FILL: begin
          if (f > open_qty(prior)) begin
            overfill = 1;
            removed  = 1;
          end else begin
            next_order.filled = prior.filled + f;
            if (open_of(next_order.total, next_order.filled) == 0) removed = 1;
          end
        end
        RPT_ACK_REPLACE: begin
          if (!prior.replace_pending) begin
            applied = 0;
          end else begin
            next_order.price           = prior.pending_price;
            next_order.total           = prior.pending_total;
            next_order.current_level   = prior.pending_level;
            next_order.current_added   = prior.pending_added;
            next_order.replace_pending = 0;
            if (open_of(next_order.total, next_order.filled) == 0) removed = 1;
          end
        end
        RPT_REJECT_REPLACE: begin
          if (!prior.replace_pending) applied = 0;
          else next_order.replace_pending = 0;
        end
        RPT_REJECT_NEW, RPT_CANCEL_CONFIRM: removed = 1;
        RPT_REJECT_CANCEL: begin
          if (!prior.cancel_pending) applied = 0;
          else next_order.cancel_pending = 0;
        end
        default:                            applied = 0;
      endcase
      if (!next_order.replace_pending) begin
        next_order.pending_price = 0;
        next_order.pending_total = 0;
        next_order.pending_level = 0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Expected outputs of one op
    // -------------------------------------------------------------------------
    function expect_t evaluate(input op_t op);
      expect_t e;
      bit      good;
      bit      found;
      bit      differ;
      order_t  o;
      order_t  next_order;
      bit      applied;
      bit      removed;
      bit      overfill;
      wide_t   released_notional;
      wide_t   released_quantity;

      e              = '{default: '0};
      e.key.seq      = op.seq;
      e.cost.seq     = op.seq;
      e.cost.outcome = RPT_OUT_APPLIED;
      good           = fields_good(op);
      found          = is_live(op.port, op.coid);
      if (found) o = orders[order_id(op.port, op.coid)];
      differ = found && (o.session != op.session || o.account != op.account ||
                         o.sym_key != op.sym_key || o.side != op.side);

      // Account and pair
      if (op.kind == OP_REPORT) begin
        e.key.active = !op.fail[CHK_MALFORMED] && found;
        e.key.side   = SIDE_E_BUY;
        if (e.key.active) begin
          e.key.account = o.account;
          e.key.firm    = o.firm;
          e.key.trader  = o.trader;
          e.key.session = o.session;
          e.key.sym_key = o.sym_key;
          e.key.side    = o.side;
          e.key.pair0   = o.pair0;
          e.key.pair1   = o.pair1;
        end
      end else begin
        e.key.active  = (op.kind == OP_NEW || op.kind == OP_REPLACE) && good;
        e.key.account = op.account;
        e.key.session = op.session;
        e.key.sym_key = op.sym_key;
        e.key.side    = op.side;
        e.key.pair0   = op.hash.pair0;
        e.key.pair1   = op.hash.pair1;
        // Replace and cancel carry the levels recorded by the new order
        if ((op.kind == OP_REPLACE || op.kind == OP_CANCEL) && good && found) begin
          e.key.firm   = o.firm;
          e.key.trader = o.trader;
        end
        // A generated cancel carries the recorded fields instead of its own
        if (op.kind == OP_CANCEL && op.generated) begin
          e.key.session = found ? o.session : '0;
          e.key.account = found ? o.account : '0;
          e.key.sym_key = found ? o.sym_key : '0;
          e.key.side    = found ? o.side : SIDE_E_BUY;
          e.key.pair0   = found ? o.pair0 : '0;
          e.key.pair1   = found ? o.pair1 : '0;
        end
      end

      case (op.kind)
        OP_NEW:
        if (good) begin
          e.cost.check             = 1;
          e.cost.need_pair         = 1;
          e.cost.cost              = NOTIONAL_W'(wide_t'(op.price) * wide_t'(op.qty));
          e.cost.dq                = POS_W'(op.qty);
          e.fail[CHK_DUPLICATE_ID] = found;
          e.fail[CHK_BOOK_FULL]    = book_full(op);
        end
        OP_REPLACE:
        if (good) begin
          e.fail[CHK_UNKNOWN_ID] = !found;
          if (found) begin
            e.fail[CHK_MISMATCH] = differ;
            e.fail[CHK_PENDING]  = o.replace_pending || o.cancel_pending;
          end
          if (found && !differ && !o.replace_pending && !o.cancel_pending) begin
            wide_t notional_new;
            wide_t notional_old;
            wide_t quantity_new;
            wide_t quantity_old;
            quantity_new = open_of(wide_t'(op.qty), o.filled);
            quantity_old = open_of(o.total, o.filled);
            notional_new = wide_t'(op.price) * quantity_new;
            notional_old = o.price * quantity_old;
            e.cost.check = 1;
            e.cost.cost  = NOTIONAL_W'((notional_new > notional_old) ? notional_new - notional_old : 0);
            e.cost.dq = POS_W'((quantity_new > quantity_old) ? quantity_new - quantity_old : 0);
          end
        end
        OP_CANCEL:
        if (good) begin
          e.fail[CHK_UNKNOWN_ID] = !found;
          if (op.generated) e.fail[CHK_PENDING] = found && o.cancel_pending;
          else e.fail[CHK_MISMATCH] = differ;
        end
        OP_REPORT: begin
          if (op.fail[CHK_MALFORMED]) begin
            e.cost.outcome = RPT_OUT_MALFORMED;
          end else if (!found) begin
            e.cost.outcome = RPT_OUT_UNMATCHED;
          end else begin
            report_effect(op, o, next_order, applied, removed, overfill);
            if (!applied) begin
              e.cost.outcome = RPT_OUT_UNMATCHED;
            end else begin
              e.applied = 1;
              e.removed = removed;
              if (STP_EN) begin
                e.cost.stp.remove_current = removed || op.rpt == RPT_ACK_REPLACE;
                e.cost.stp.remove_pending = o.replace_pending &&
                    (removed || op.rpt == RPT_REJECT_REPLACE);
                if (e.cost.stp.remove_current) e.cost.stp.current_level = o.current_level;
                if (e.cost.stp.remove_pending) e.cost.stp.pending_level = o.pending_level;
              end
              if (overfill) e.cost.outcome = RPT_OUT_OVERFILL;
              released_notional = reserved(o) - (removed ? 0 : reserved(next_order));
              released_quantity = open_qty(o) - (removed ? 0 : open_qty(next_order));
              e.cost.release_valid    = 1;
              e.cost.release_notional = NOTIONAL_W'(released_notional);
              if (o.side == SIDE_E_BUY) e.cost.release_buy = POS_W'(released_quantity);
              else e.cost.release_sell = POS_W'(released_quantity);
              if (op.rpt == RPT_FILL) begin
                e.cost.position_delta = (o.side == SIDE_E_BUY) ? POS_W'(op.qty) : -POS_W'(op.qty);
              end
            end
          end
        end
        OP_CONTROL:
        if (op.ctl == CTL_READ_ORDER && found) begin
          e.found          = 1;
          e.data[0]        = 64'(signed'(PRICE_W'(o.price)));
          e.data[1][31:0]  = 32'(o.total);
          e.data[1][63:32] = 32'(o.filled);
          e.data[2]        = o.replace_pending ? 64'(signed'(PRICE_W'(o.pending_price))) : 0;
          e.data[3][31:0]  = o.replace_pending ? 32'(o.pending_total) : 0;
          e.data[3][32]    = o.replace_pending;
          e.data[3][33]    = o.cancel_pending;
        end
        default: ;
      endcase

      // Level change for self-trade prevention
      if (STP_EN) begin
        e.cost.stp.add   = op.kind == OP_NEW || op.kind == OP_REPLACE;
        e.cost.stp.sell  = (op.kind == OP_CANCEL && op.generated) ? 1'b0 : e.key.side != SIDE_E_BUY;
        e.cost.stp.price = PRICE_W'(op.price);
      end
      return e;
    endfunction

    // -------------------------------------------------------------------------
    // State update of a committed op
    // -------------------------------------------------------------------------
    // The level and the cycle stamp go to the version that the op adds, and
    // a new order records the firm and trader given for it.
    function void apply(input op_t op, input logic [LEVEL_W-1:0] level,
                        input logic [FIRM_W-1:0] firm, input logic [TRADER_W-1:0] trader,
                        input int now);
      bit     [35:0] id;
      order_t        o;
      order_t        next_order;
      bit            applied;
      bit            removed;
      bit            overfill;
      int            c0;
      int            c1;

      id = order_id(op.port, op.coid);
      case (op.kind)
        OP_NEW: begin
          o         = '{side: SIDE_E_BUY, default: '0};
          o.session = op.session;
          o.account = op.account;
          o.firm    = firm;
          o.trader  = trader;
          o.sym_key = op.sym_key;
          o.side    = op.side;
          o.pair0   = op.hash.pair0;
          o.pair1   = op.hash.pair1;
          o.price   = wide_t'(op.price);
          o.total   = wide_t'(op.qty);
          if (STP_EN) o.current_level = level;
          o.current_added = now;
          o.created       = now;
          c0              = bucket_count(0, int'(op.hash.book0));
          c1              = bucket_count(1, int'(op.hash.book1));
          // Emptier bucket, bank 0 on a tie, then the overflow store
          if (c0 < WAYS || c1 < WAYS) begin
            o.place = (c0 == WAYS || (c1 < WAYS && c1 < c0)) ? 1 : 0;
            if (o.place == 0) bucket_add(0, int'(op.hash.book0), 1);
            else bucket_add(1, int'(op.hash.book1), 1);
          end else begin
            o.place = 2;
            store_count++;
          end
          orders[id] = o;
          live++;
        end
        OP_REPLACE: begin
          orders[id].pending_price   = wide_t'(op.price);
          orders[id].pending_total   = wide_t'(op.qty);
          orders[id].replace_pending = 1;
          if (STP_EN) orders[id].pending_level = level;
          orders[id].pending_added = now;
        end
        OP_CANCEL: orders[id].cancel_pending = 1;
        OP_REPORT: begin
          o = orders[id];
          report_effect(op, o, next_order, applied, removed, overfill);
          if (removed) begin
            if (o.place == 0) bucket_add(0, int'(op.hash.book0), -1);
            else if (o.place == 1) bucket_add(1, int'(op.hash.book1), -1);
            else store_count--;
            orders.delete(id);
            live--;
          end else begin
            orders[id] = next_order;
          end
        end
        default:   ;
      endcase
    endfunction

  endclass

endpackage
