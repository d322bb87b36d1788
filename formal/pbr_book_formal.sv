// =============================================================================
// pbr_book_formal.sv : order slot and index way ownership harness
// =============================================================================

module pbr_book_formal
  import pbr_pkg::*;
  import pbr_book_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     op_valid,
    input op_kind_e                 kind,
    input rpt_kind_e                rpt,
    input logic                     port,
    input logic      [         3:0] coid,
    input logic      [   QTY_W-1:0] qty,
    input logic      [ PRICE_W-1:0] price,
    input logic                     field_fail,
    input logic                     malformed,
    input logic                     account,
    input logic                     sym_key,
    input side_e                    side,
    input logic                     commit,
    input logic                     generated,
    input logic                     probe_cam,
    input logic      [ LEVEL_W-1:0] stp_level,
    input logic      [  FIRM_W-1:0] level_firm,
    input logic      [TRADER_W-1:0] level_trader
);

  localparam int unsigned SWEEP_END = N_ORDERS;
  localparam int unsigned WAY_COUNT = 2 * BOOK_BUCKETS * BOOK_WAYS;

  // ---------------------------------------------------------------------------
  // Reset and init sweep
  // ---------------------------------------------------------------------------
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (started || !rst_n);

  pbr_cfg_if cfg ();

  logic swept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.sweep_addr <= '0;
      swept          <= 1'b0;
    end else if (!swept) begin
      cfg.sweep_addr <= cfg.sweep_addr + 1'b1;
      swept          <= (32'(cfg.sweep_addr) == SWEEP_END - 1);
    end
  end

  assign cfg.sweep    = rst_n && !swept;
  assign cfg.valid    = 1'b0;
  assign cfg.table_id = CFG_NONE;
  assign cfg.index    = '0;
  assign cfg.data     = '0;

  // ---------------------------------------------------------------------------
  // Ops
  // ---------------------------------------------------------------------------
  // Keys come from a port bit and four bits of client order ID, and each
  // key has fixed buckets, as the ingress hash gives.
  op_t        op;
  order_key_t op_key;
  logic       op_modifies;

  always_comb begin
    op                     = '0;
    op.kind                = kind;
    op.port                = PORT_W'(port);
    op.coid                = COID_W'(coid);
    op.qty                 = qty;
    op.price               = price;
    op.account             = ACCOUNT_W'(account);
    op.sym_key             = KEY_W'(sym_key);
    op.side                = side;
    op.rpt                 = rpt;
    op.fail[1]             = field_fail;
    op.fail[CHK_MALFORMED] = malformed;
    op.hash.book0          = BOOK_BKT_W'(coid[1:0] ^ {1'b0, port});
    op.hash.book1          = BOOK_BKT_W'(coid[3:2]);
    op.generated           = generated;
    // A probe names one bucket for both banks, and its other fields are left
    // free, which covers the zeros that the walker sends
    if (kind == OP_PROBE) begin
      op.probe_cam  = probe_cam;
      op.hash.book0 = BOOK_BKT_W'(coid[1:0]);
      op.hash.book1 = BOOK_BKT_W'(coid[1:0]);
    end
  end

  assign op_key.port = PORT_W'(port);
  assign op_key.coid = COID_W'(coid);
  assign op_modifies = ((kind == OP_NEW || kind == OP_CANCEL || kind == OP_REPLACE) &&
                        !field_fail) || (kind == OP_REPORT && !malformed);

  always_comb begin
    assume (kind inside {OP_NONE, OP_NEW, OP_CANCEL, OP_REPLACE, OP_MALFORMED, OP_REPORT, OP_PROBE});
    if (generated) assume (kind == OP_CANCEL);
    if (!rst_n || !swept) assume (!op_valid);
  end

  // The sequencer keeps ops on one order at least four issue slots apart
  logic       recent_valid[3];
  order_key_t recent_key  [3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 3; i++) recent_valid[i] <= 1'b0;
    end else begin
      recent_valid[0] <= op_valid && op_modifies;
      recent_valid[1] <= recent_valid[0];
      recent_valid[2] <= recent_valid[1];
    end
    recent_key[0] <= op_key;
    recent_key[1] <= recent_key[0];
    recent_key[2] <= recent_key[1];
  end

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      if (op_valid && op_modifies && recent_valid[i]) assume (recent_key[i] != op_key);
    end
  end

  // ---------------------------------------------------------------------------
  // Order book
  // ---------------------------------------------------------------------------
  logic                      key_valid;
  cg_key_t                   key;
  logic                      cost_valid;
  cg_cost_t                  cost;
  check_map_t                book_fail;
  logic                      order_found;
  logic          [3:0][63:0] order_data;
  probe_result_t             probe_result;
  logic                      commit_valid;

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

  // The commit group commits valid ops only, never one with a book check
  // bit, and always an applied report. Any other op may be refused.
  logic applied;

  always_ff @(posedge clk) begin
    if (!rst_n) applied <= 1'b0;
    else applied <= cost_valid && cost.release_valid;
  end

  // Commit valid is the op in c8, six cycles after its issue
  logic [5:0] issued;

  always_ff @(posedge clk) begin
    if (!rst_n) issued <= '0;
    else issued <= {issued[4:0], op_valid};
  end

  assign commit_valid = issued[5];

  always_comb begin
    if (commit && commit_valid) assume (book_fail == '0);
    if (applied) assume (commit);
  end

`ifdef PBR_BOOK_PROOF_WAYS

  // ---------------------------------------------------------------------------
  // Index ways held valid, as committed
  // ---------------------------------------------------------------------------
  typedef logic [1:0][BOOK_WAYS-1:0] occupancy_t;

  logic [1:0][BOOK_BUCKETS-1:0][BOOK_WAYS-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (dut.take && dut.pending_write.valid) begin
      held[dut.pending_write.bank][dut.pending_write.bucket][dut.pending_write.way] <=
          dut.pending_write.set;
    end
  end

  function automatic occupancy_t held_at(input logic [BOOK_BKT_W-1:0] book0,
                                         input logic [BOOK_BKT_W-1:0] book1);
    occupancy_t ways;
    ways[0] = held[0][book0];
    ways[1] = held[1][book1];
    return ways;
  endfunction

  function automatic occupancy_t patched(input occupancy_t ways, input logic [BOOK_BKT_W-1:0] book0,
                                         input logic [BOOK_BKT_W-1:0] book1);
    occupancy_t result;
    result = ways;
    if (dut.write_back.valid &&
        dut.write_back.bucket == (dut.write_back.bank ? book1 : book0)) begin
      result[dut.write_back.bank][dut.write_back.way] = dut.write_back.set;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // A new order takes a way that no order holds
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && swept) begin
      p_insert_way_free :
      assert (!(dut.take && dut.pending_write.valid && dut.pending_write.set) ||
                                  !held[dut.pending_write.bank][dut.pending_write.bucket]
                                      [dut.pending_write.way]);
    end
  end

  // Stored valid bits match, except the way written back this cycle
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar w = 0; w < BOOK_WAYS; w++) begin : g_way
      for (genvar r = 0; r < BOOK_BUCKETS; r++) begin : g_row
        index_way_t stored;
        logic       written;

        assign stored = dut.g_bank[b].g_way[w].u_way.g_flops.mem[r];
        assign written = dut.write_back.valid && dut.write_back.bank == 1'(b) &&
            dut.write_back.way == BOOK_WAY_W'(w) && dut.write_back.bucket == BOOK_BKT_W'(r);

        always_comb begin
          if (rst_n && started && (swept || r < 32'(cfg.sweep_addr)) && !written) begin
            p_stored : assert (stored.valid == held[b][r][w]);
          end
        end
      end
    end
  end

  // Bucket occupancy carried by each stage matches the committed ways
  always_comb begin
    if (rst_n && started) begin
      p_idle_in_sweep :
      assert (swept || !(dut.valid3 || dut.valid4 || dut.stage_valid[5] ||
                                           dut.stage_valid[6] || dut.stage_valid[7] ||
                                           dut.stage_valid[8] || dut.write_back.valid));
      p_held_in_sweep : assert (swept || held == '0);
      p_sweep_range : assert (swept || 32'(cfg.sweep_addr) < SWEEP_END);
      p_write_back_held :
      assert (!dut.write_back.valid ||
                                  held[dut.write_back.bank][dut.write_back.bucket]
                                      [dut.write_back.way] == dut.write_back.set);
      p_stage3 :
      assert (!dut.valid3 || dut.occupancy3 == held_at(dut.op3.hash.book0, dut.op3.hash.book1));
      p_stage4 :
      assert (!dut.valid4 || patched(
          dut.occupancy4, dut.op4.hash.book0, dut.op4.hash.book1
      ) == held_at(
          dut.op4.hash.book0, dut.op4.hash.book1
      ));
      p_stage5 :
      assert (!dut.stage_valid[5] || patched(
          dut.occupancy5, dut.stage_book0[5], dut.stage_book1[5]
      ) == held_at(
          dut.stage_book0[5], dut.stage_book1[5]
      ));
      p_stage6 :
      assert (!dut.stage_valid[6] || patched(
          dut.occupancy6, dut.stage_book0[6], dut.stage_book1[6]
      ) == held_at(
          dut.stage_book0[6], dut.stage_book1[6]
      ));
      p_stage7 :
      assert (!dut.stage_valid[7] || patched(
          dut.occupancy7, dut.stage_book0[7], dut.stage_book1[7]
      ) == held_at(
          dut.stage_book0[7], dut.stage_book1[7]
      ));
      p_stage8 :
      assert (!dut.stage_valid[8] || dut.occupancy8 == held_at(
          dut.stage_book0[8], dut.stage_book1[8]
      ));
    end
  end

`else

  // ---------------------------------------------------------------------------
  // Shadow owners of slots and index ways
  // ---------------------------------------------------------------------------
  logic                          do_insert;
  logic                          do_remove;
  logic                          do_write;
  logic                          insert_in_cam;
  logic                          remove_in_cam;
  logic        [ORDER_IDX_W-1:0] insert_slot;
  logic        [ORDER_IDX_W-1:0] remove_slot;
  int unsigned                   insert_way;
  int unsigned                   remove_way;
  order_key_t                    commit_key;

  assign do_insert = dut.do_insert;
  assign do_remove = dut.do_remove;
  assign do_write = dut.do_write && !dut.stage_insert[8];
  assign insert_in_cam = dut.alloc_location.in_cam;
  assign remove_in_cam = dut.stage_prior[8].location.in_cam;
  assign insert_slot = dut.free_slot;
  assign remove_slot = dut.stage_prior[8].slot;
  assign commit_key = dut.stage_key[8];
  assign insert_way = way_number(
      dut.alloc_location.bank,
      dut.alloc_location.bank ? dut.stage_book1[8] : dut.stage_book0[8],
      dut.alloc_location.way
  );
  assign remove_way = way_number(
      dut.stage_prior[8].location.bank,
      dut.stage_prior[8].location.bank ? dut.stage_book1[8] : dut.stage_book0[8],
      dut.stage_prior[8].location.way
  );

  function automatic int unsigned way_number(input logic bank, input logic [BOOK_BKT_W-1:0] bucket,
                                             input logic [BOOK_WAY_W-1:0] way);
    return (int'(bank) * BOOK_BUCKETS + int'(bucket)) * BOOK_WAYS + int'(way);
  endfunction

  logic       [ N_ORDERS-1:0] slot_owned;
  order_key_t                 slot_owner [ N_ORDERS];
  logic       [WAY_COUNT-1:0] way_owned;
  order_key_t                 way_owner  [WAY_COUNT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_owned <= '0;
      way_owned  <= '0;
    end else begin
      if (do_insert) begin
        slot_owned[insert_slot] <= 1'b1;
        if (!insert_in_cam) way_owned[insert_way] <= 1'b1;
      end
      if (do_remove) begin
        slot_owned[remove_slot] <= 1'b0;
        if (!remove_in_cam) way_owned[remove_way] <= 1'b0;
      end
    end
    if (do_insert) slot_owner[insert_slot] <= commit_key;
    if (do_insert && !insert_in_cam) way_owner[insert_way] <= commit_key;
  end

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && swept) begin
      p_insert_slot_free : assert (!do_insert || !slot_owned[insert_slot]);
      p_insert_way_free : assert (!do_insert || insert_in_cam || !way_owned[insert_way]);
      p_remove_slot_owned :
      assert (!do_remove || (slot_owned[remove_slot] && slot_owner[remove_slot] == commit_key));
      p_remove_way_owned :
      assert (!do_remove || remove_in_cam || (way_owned[remove_way] &&
                                                  way_owner[remove_way] == commit_key));
      p_write_slot_owned :
      assert (!do_write || (slot_owned[remove_slot] && slot_owner[remove_slot] == commit_key));
      p_no_cam : assert (!(do_insert && insert_in_cam));
      p_slots_conserved : assert (dut.free_count + dut.live_count == LIVE_W'(N_ORDERS));
      p_live_slots : assert (dut.live_count == LIVE_W'($countones(slot_owned)));
      p_live_ways : assert (dut.live_count == LIVE_W'($countones(way_owned)));
    end
  end

  // ---------------------------------------------------------------------------
  // Walker probes and generated cancels
  // ---------------------------------------------------------------------------
  // Neither op asks the book for a change of place, and a probe asks for none
  // at all, whatever its commit. A probe returns the ways and CAM entries as
  // committed up to its own c2, which the shadows hold in its c3. That result
  // is proved in a job of its own, because it keeps the whole read path in
  // the model.
  logic       [ CAM_DEPTH-1:0] cam_owned;
  order_key_t                  cam_owner        [CAM_DEPTH];
  logic       [           6:0] probe_stages;
  logic       [           5:0] generated_stages;
  logic                        probe_cam_q;
  logic       [BOOK_BKT_W-1:0] probe_bucket_q;
  logic       [PROBE_KEYS-1:0] expected_found;
  probe_key_t [PROBE_KEYS-1:0] expected_keys;
  logic       [PROBE_KEYS-1:0] expected_found_q;
  probe_key_t [PROBE_KEYS-1:0] expected_keys_q;
  logic                        probe_checked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cam_owned        <= '0;
      probe_stages     <= '0;
      generated_stages <= '0;
      probe_checked    <= 1'b0;
    end else begin
      if (do_insert && insert_in_cam) cam_owned[dut.alloc_location.cam_entry] <= 1'b1;
      if (do_remove && remove_in_cam) cam_owned[dut.stage_prior[8].location.cam_entry] <= 1'b0;
      probe_stages     <= {probe_stages[5:0], op_valid && kind == OP_PROBE};
      generated_stages <= {generated_stages[4:0], op_valid && generated};
      probe_checked    <= swept && probe_stages[0];
    end
    if (do_insert && insert_in_cam) cam_owner[dut.alloc_location.cam_entry] <= commit_key;
    probe_cam_q      <= op.probe_cam;
    probe_bucket_q   <= op.hash.book0;
    expected_found_q <= expected_found;
    expected_keys_q  <= expected_keys;
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < BOOK_WAYS; w++) begin
        expected_found[b*BOOK_WAYS+w] =
            way_owned[way_number(1'(b), probe_bucket_q, BOOK_WAY_W'(w))];
        expected_keys[b*BOOK_WAYS+w].port =
            way_owner[way_number(1'(b), probe_bucket_q, BOOK_WAY_W'(w))].port;
        expected_keys[b*BOOK_WAYS+w].coid =
            way_owner[way_number(1'(b), probe_bucket_q, BOOK_WAY_W'(w))].coid;
      end
    end
    if (probe_cam_q) begin
      for (int e = 0; e < CAM_DEPTH; e++) begin
        expected_found[e]     = cam_owned[e];
        expected_keys[e].port = cam_owner[e].port;
        expected_keys[e].coid = cam_owner[e].coid;
      end
    end
  end

  always_comb begin
    if (rst_n && swept && probe_stages[5]) begin
      p_probe_inert :
      assert (!dut.stage_insert[8] && !dut.stage_remove[8] && !dut.stage_write && !do_insert &&
              !do_remove && !dut.do_write);
    end
    if (rst_n && swept && generated_stages[5]) begin
      p_generated_place : assert (!dut.stage_insert[8] && !dut.stage_remove[8]);
    end
  end

`ifdef PBR_BOOK_PROOF_PROBE
  always_comb begin
    if (rst_n && started) begin
      p_probe_spacing : assert (probe_result.valid == probe_stages[1]);
      p_probe_idle : assert (probe_result.valid || probe_result.found == '0);
    end
    if (rst_n && probe_checked) begin
      p_probe_found : assert (probe_result.found == expected_found_q);
    end
  end

  for (genvar k = 0; k < PROBE_KEYS; k++) begin : g_probe_key
    always_comb begin
      if (rst_n && probe_checked) begin
        p_probe_key : assert (!expected_found_q[k] || probe_result.keys[k] == expected_keys_q[k]);
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Reuse inside the window
  // ---------------------------------------------------------------------------
  // A slot freed in the last three cycles goes to a third order while a
  // younger op on the freed order is still between c5 and c8.
  logic       [            2:0] recent_remove;
  order_key_t                   removed_key;
  logic       [ORDER_IDX_W-1:0] removed_slot;
  logic                         younger_in_window;

  always_ff @(posedge clk) begin
    if (!rst_n) recent_remove <= '0;
    else recent_remove <= {recent_remove[1:0], do_remove};
    if (do_remove) begin
      removed_key  <= commit_key;
      removed_slot <= remove_slot;
    end
  end

  always_comb begin
    younger_in_window = 1'b0;
    for (int s = 5; s <= 8; s++) begin
      if (dut.stage_valid[s] && dut.stage_modifies[s] && dut.stage_key[s] == removed_key) begin
        younger_in_window = 1'b1;
      end
    end
  end

`ifdef PBR_BOOK_COVER_REUSE
  always_comb begin
    if (rst_n) begin
      c_reuse_in_window :
      cover ((|recent_remove) && do_insert && insert_slot == removed_slot &&
             commit_key != removed_key && younger_in_window);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Recorded firm and trader
  // ---------------------------------------------------------------------------
  // Each slot keeps the levels given to its new order at c5. Every later
  // write keeps them, and every op that writes or removes the order carried
  // them at c4, whatever distance its record was forwarded over.
  logic [  FIRM_W-1:0] given_firm    [     6:8];
  logic [TRADER_W-1:0] given_trader  [     6:8];
  logic [  FIRM_W-1:0] carried_firm  [     5:8];
  logic [TRADER_W-1:0] carried_trader[     5:8];
  logic [  FIRM_W-1:0] slot_firm     [N_ORDERS];
  logic [TRADER_W-1:0] slot_trader   [N_ORDERS];

  always_ff @(posedge clk) begin
    given_firm[6]     <= level_firm;
    given_trader[6]   <= level_trader;
    carried_firm[5]   <= key.firm;
    carried_trader[5] <= key.trader;
    for (int s = 7; s <= 8; s++) begin
      given_firm[s]   <= given_firm[s-1];
      given_trader[s] <= given_trader[s-1];
    end
    for (int s = 6; s <= 8; s++) begin
      carried_firm[s]   <= carried_firm[s-1];
      carried_trader[s] <= carried_trader[s-1];
    end
    if (do_insert) begin
      slot_firm[insert_slot]   <= given_firm[8];
      slot_trader[insert_slot] <= given_trader[8];
    end
  end

  always_comb begin
    if (rst_n && swept) begin
      p_insert_pair :
      assert (!do_insert || (dut.stage_entry[8].firm == given_firm[8] &&
                             dut.stage_entry[8].trader == given_trader[8]));
      p_write_pair :
      assert (!do_write || (dut.stage_entry[8].firm == slot_firm[remove_slot] &&
                            dut.stage_entry[8].trader == slot_trader[remove_slot]));
      p_carried_pair :
      assert (!(do_write || do_remove) || (carried_firm[8] == slot_firm[remove_slot] &&
                                           carried_trader[8] == slot_trader[remove_slot]));
    end
  end

  // A removal four slots behind the new order whose pair it carries
  logic [3:0]                  pair_inserts;
  logic [3:0][ORDER_IDX_W-1:0] pair_insert_slots;

  always_ff @(posedge clk) begin
    if (!rst_n) pair_inserts <= '0;
    else pair_inserts <= {pair_inserts[2:0], do_insert};
    pair_insert_slots <= {pair_insert_slots[2:0], insert_slot};
  end

`ifdef PBR_BOOK_COVER_PAIR
  always_comb begin
    if (rst_n) begin
      c_pair_forwarded :
      cover (do_remove && pair_inserts[3] && pair_insert_slots[3] == remove_slot &&
             carried_firm[8] != '0 && carried_trader[8] != '0);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Self-trade levels of the live versions
  // ---------------------------------------------------------------------------
  // Each slot keeps the level given to its current and pending version when
  // they were added, and every removal the book reports must name them.
  if (STP_EN) begin : g_levels
    rpt_kind_e                  rpt_stage    [     3:8];
    logic                       replace_stage[     3:8];
    stp_change_t                stp8;
    logic        [ LEVEL_W-1:0] current_level[N_ORDERS];
    logic        [ LEVEL_W-1:0] pending_level[N_ORDERS];
    logic        [N_ORDERS-1:0] pending_live;
    logic                       ack8;
    logic                       reject8;

    always_ff @(posedge clk) begin
      rpt_stage[3]     <= rpt;
      replace_stage[3] <= (kind == OP_REPLACE);
      for (int s = 4; s <= 8; s++) begin
        rpt_stage[s]     <= rpt_stage[s-1];
        replace_stage[s] <= replace_stage[s-1];
      end
      stp8 <= cost.stp;
    end

    assign ack8    = applied && rpt_stage[8] == RPT_ACK_REPLACE;
    assign reject8 = applied && rpt_stage[8] == RPT_REJECT_REPLACE;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_live <= '0;
      end else begin
        if (do_write && replace_stage[8]) pending_live[remove_slot] <= 1'b1;
        if ((ack8 || reject8) && commit_valid) pending_live[remove_slot] <= 1'b0;
        if (do_remove) pending_live[remove_slot] <= 1'b0;
        if (do_insert) pending_live[insert_slot] <= 1'b0;
      end
      if (do_insert) current_level[insert_slot] <= stp_level;
      if (do_write && replace_stage[8]) pending_level[remove_slot] <= stp_level;
      if (ack8 && commit_valid && !do_remove)
        current_level[remove_slot] <= pending_level[remove_slot];
    end

    // A removal four slots behind the new order whose level it names
    logic [3:0]                  insert_history;
    logic [3:0][ORDER_IDX_W-1:0] insert_slot_history;

    always_ff @(posedge clk) begin
      if (!rst_n) insert_history <= '0;
      else insert_history <= {insert_history[2:0], do_insert};
      insert_slot_history <= {insert_slot_history[2:0], insert_slot};
    end

`ifdef PBR_BOOK_COVER_LEVEL
    always_comb begin
      if (rst_n) begin
        c_level_forwarded :
        cover (commit_valid && stp8.remove_current && insert_history[3] &&
               insert_slot_history[3] == remove_slot && current_level[remove_slot] != '0);
      end
    end
`endif

    always_comb begin
      if (rst_n && swept && commit_valid) begin
        p_remove_current :
        assert (stp8.remove_current == (applied && (do_remove || rpt_stage[8] == RPT_ACK_REPLACE)));
        p_remove_pending :
        assert (stp8.remove_pending == (applied && pending_live[remove_slot] &&
                                        (do_remove || rpt_stage[8] == RPT_REJECT_REPLACE)));
        p_current_level :
        assert (!stp8.remove_current || stp8.current_level == current_level[remove_slot]);
        p_pending_level :
        assert (!stp8.remove_pending || stp8.pending_level == pending_level[remove_slot]);
      end
    end
  end

`endif

endmodule
