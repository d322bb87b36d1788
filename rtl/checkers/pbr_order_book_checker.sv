// =============================================================================
// pbr_order_book_checker.sv : order book invariants
// =============================================================================

module pbr_order_book_checker
  import pbr_pkg::*;
  import pbr_book_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                           op_valid,
    input logic          [     SEQ_W-1:0] op_seq,
    input logic                           key_valid,
    input logic          [     SEQ_W-1:0] key_seq,
    input logic          [    FIRM_W-1:0] key_firm,
    input logic          [  TRADER_W-1:0] key_trader,
    input logic          [    FIRM_W-1:0] level_firm,
    input logic          [  TRADER_W-1:0] level_trader,
    input logic                           cost_valid,
    input logic          [     SEQ_W-1:0] cost_seq,
    input logic                           release_valid,
    input check_map_t                     book_fail,
    input logic                           commit_valid,
    input logic                           commit,
    input logic                           sweep,
    input logic                           probe_issue,
    input logic                           probe_cam,
    input logic          [BOOK_BKT_W-1:0] probe_book0,
    input logic          [BOOK_BKT_W-1:0] probe_book1,
    input probe_result_t                  probe_result,
    input logic                           key_active,

    // Internals
    input logic                                             valid4,
    input op_kind_e                                         kind4,
    input logic                                             generated4,
    input check_map_t                                       fail4,
    input order_key_t                                       key4,
    input logic           [             2:0]                near_valid,
    input logic           [             2:0]                near_modifies,
    input order_key_t     [             2:0]                near_key,
    input logic                                             do_insert,
    input logic                                             do_remove,
    input logic           [ ORDER_IDX_W-1:0]                insert_slot,
    input logic           [ ORDER_IDX_W-1:0]                remove_slot,
    input logic                                             do_write,
    input logic                                             insert,
    input logic                                             remove,
    input logic                                             write,
    input order_key_t                                       commit_key,
    input logic           [  BOOK_BKT_W-1:0]                commit_book0,
    input logic           [  BOOK_BKT_W-1:0]                commit_book1,
    input book_location_t                                   insert_location,
    input book_location_t                                   remove_location,
    input logic                                             commit_stage_valid,
    input logic           [             1:0][BOOK_WAYS-1:0] occupancy8,
    input logic                                             free_valid,
    input logic           [      LIVE_W-1:0]                free_count,
    input logic           [      LIVE_W-1:0]                live_count,
    input logic           [   CAM_DEPTH-1:0]                cam_valid,
    input order_key_t                                       cam_key           [CAM_DEPTH],
    input logic                                             array_we,
    input logic           [ ORDER_IDX_W-1:0]                array_waddr,
    // Only the version fields of the written entry are read
    /* verilator lint_off UNUSEDSIGNAL */
    input book_entry_t                                      array_wdata,
    input logic           [ORDER_WORD_W-1:0]                array_wword,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [     LEVEL_W-1:0]                stp_level
);

  // ---------------------------------------------------------------------------
  // Stage spacing and sequence numbers
  // ---------------------------------------------------------------------------
  // Armed once the history that $past looks at lies after reset
  logic [2:0] since_reset;
  logic       armed;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (!armed) since_reset <= since_reset + 1'b1;
  end

  assign armed = (since_reset == 3'd6);

  a_key_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> key_valid == $past(op_valid, 2));

  a_cost_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> cost_valid == $past(op_valid, 5));

  a_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) armed |-> commit_valid == $past(
      op_valid, 6
  ));

  a_key_seq :
  assert property (@(posedge clk) disable iff (!rst_n) key_valid |-> key_seq == $past(op_seq, 2));

  a_cost_seq :
  assert property (@(posedge clk) disable iff (!rst_n) cost_valid |-> cost_seq == $past(op_seq, 5));

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------
  a_no_op_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> !sweep);

  // Modifying ops on one order arrive at least four slots apart
  logic       modifies4;
  logic [2:0] near_same;

  assign modifies4 = ((kind4 == OP_NEW || kind4 == OP_CANCEL || kind4 == OP_REPLACE) &&
                 (fail4 & (FIELD_MASK | 32'h1)) == '0) ||
      (kind4 == OP_REPORT && !fail4[CHK_MALFORMED]);

  for (genvar d = 0; d < 3; d++) begin : g_near
    assign near_same[d] = near_valid[d] && near_modifies[d] && (near_key[d] == key4);
  end

  a_order_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) valid4 && modifies4 |-> near_same == '0);

  // A book check bit always blocks the commit
  a_commit_clean :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid && commit |-> book_fail == '0);

  // An applied report is always committed
  a_report_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cost_valid && release_valid |=> commit_valid && commit);

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  logic swept;
  logic owned [N_ORDERS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swept <= 1'b0;
      for (int i = 0; i < N_ORDERS; i++) owned[i] <= 1'b0;
    end else begin
      if ($fell(sweep)) swept <= 1'b1;
      if (do_insert) owned[insert_slot] <= 1'b1;
      if (do_remove) owned[remove_slot] <= 1'b0;
    end
  end

  a_live_bound :
  assert property (@(posedge clk) disable iff (!rst_n) live_count <= LIVE_W'(N_ORDERS));

  a_slot_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept && !sweep |-> free_count + live_count == LIVE_W'(N_ORDERS));

  a_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n) do_insert |-> free_valid);

  // Each check registers the shadow entries at the slot and ways that the
  // commit touches and is asserted a cycle later. Verilator copies every
  // array that an assertion reads at each clock edge, so the properties read
  // only these registers.
  logic inserted;
  logic removed;
  logic rewritten;
  logic insert_slot_owned;
  logic remove_slot_owned;

  always_ff @(posedge clk) begin
    inserted          <= rst_n && do_insert;
    removed           <= rst_n && do_remove;
    rewritten         <= rst_n && do_write && !insert;
    insert_slot_owned <= owned[insert_slot];
    remove_slot_owned <= owned[remove_slot];
  end

  a_slot_once :
  assert property (@(posedge clk) disable iff (!rst_n) inserted |-> !insert_slot_owned);

  a_slot_owned :
  assert property (@(posedge clk) disable iff (!rst_n) removed |-> remove_slot_owned);

  // ---------------------------------------------------------------------------
  // Owners of slots and index ways
  // ---------------------------------------------------------------------------
  // Each way is numbered by bank, bucket and way. A remove and a write must
  // reach the slot and way that their own order was given.
  localparam int unsigned WAY_COUNT = 2 * BOOK_BUCKETS * BOOK_WAYS;
  localparam int unsigned WAY_NUMBER_W = idx_w(WAY_COUNT);

  // Only the bank and way of a location are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WAY_NUMBER_W-1:0] way_number(input book_location_t location,
                                                         input logic [BOOK_BKT_W-1:0] book0,
                                                         input logic [BOOK_BKT_W-1:0] book1);
    logic [BOOK_BKT_W-1:0] bucket;
    bucket = location.bank ? book1 : book0;
    return WAY_NUMBER_W'({location.bank, bucket, location.way});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  order_key_t                    slot_owner [ N_ORDERS];
  logic       [   WAY_COUNT-1:0] way_owned;
  order_key_t                    way_owner  [WAY_COUNT];
  logic       [      LIVE_W-1:0] ways_held;
  logic       [WAY_NUMBER_W-1:0] insert_way;
  logic       [WAY_NUMBER_W-1:0] remove_way;

  assign insert_way = way_number(insert_location, commit_book0, commit_book1);
  assign remove_way = way_number(remove_location, commit_book0, commit_book1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      way_owned <= '0;
      ways_held <= '0;
    end else begin
      if (do_insert && !insert_location.in_cam) way_owned[insert_way] <= 1'b1;
      if (do_remove && !remove_location.in_cam) way_owned[remove_way] <= 1'b0;
      ways_held <= ways_held + LIVE_W'(do_insert && !insert_location.in_cam) -
          LIVE_W'(do_remove && !remove_location.in_cam);
    end
  end

  always_ff @(posedge clk) begin
    if (do_insert) slot_owner[insert_slot] <= commit_key;
    if (do_insert && !insert_location.in_cam) way_owner[insert_way] <= commit_key;
  end

  // Entries at the commit's slot and ways
  logic       way_inserted;
  logic       way_removed;
  order_key_t touched_key;
  order_key_t remove_slot_owner;
  logic       insert_way_owned;
  logic       remove_way_owned;
  order_key_t remove_way_owner;

  always_ff @(posedge clk) begin
    way_inserted      <= rst_n && do_insert && !insert_location.in_cam;
    way_removed       <= rst_n && do_remove && !remove_location.in_cam;
    touched_key       <= commit_key;
    remove_slot_owner <= slot_owner[remove_slot];
    insert_way_owned  <= way_owned[insert_way];
    remove_way_owned  <= way_owned[remove_way];
    remove_way_owner  <= way_owner[remove_way];
  end

  a_slot_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      removed |-> remove_slot_owner == touched_key);

  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      rewritten |-> remove_slot_owned && remove_slot_owner == touched_key);

  a_way_free :
  assert property (@(posedge clk) disable iff (!rst_n) way_inserted |-> !insert_way_owned);

  a_way_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      way_removed |-> remove_way_owned && remove_way_owner == touched_key);

  a_ways_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept && !sweep |-> live_count == ways_held + LIVE_W'($countones(
      cam_valid
  )));

  // The occupancy seen at the commit is the committed state of both buckets
  logic [1:0][BOOK_WAYS-1:0] held8;

  always_comb begin
    for (int w = 0; w < BOOK_WAYS; w++) begin
      held8[0][w] = way_owned[{1'b0, commit_book0, BOOK_WAY_W'(w)}];
      held8[1][w] = way_owned[{1'b1, commit_book1, BOOK_WAY_W'(w)}];
    end
  end

  logic                      occupancy_checked;
  logic [1:0][BOOK_WAYS-1:0] occupancy_seen;
  logic [1:0][BOOK_WAYS-1:0] held_seen;

  always_ff @(posedge clk) begin
    occupancy_checked <= rst_n && swept && commit_stage_valid;
    occupancy_seen    <= occupancy8;
    held_seen         <= held8;
  end

  a_occupancy_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy_checked |-> occupancy_seen == held_seen);

  // ---------------------------------------------------------------------------
  // Overflow CAM holds each key once
  // ---------------------------------------------------------------------------
  logic cam_twice;

  always_comb begin
    cam_twice = 1'b0;
    for (int i = 0; i < CAM_DEPTH; i++) begin
      for (int j = i + 1; j < CAM_DEPTH; j++) begin
        if (cam_valid[i] && cam_valid[j] && cam_key[i] == cam_key[j]) cam_twice = 1'b1;
      end
    end
  end

  a_cam_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !cam_twice);

  // ---------------------------------------------------------------------------
  // Stored order of the two versions
  // ---------------------------------------------------------------------------
  logic [NOTIONAL_W-1:0] written_current;
  logic [NOTIONAL_W-1:0] written_pending;
  logic                  order_kept;

  assign written_current = NOTIONAL_W'(array_wdata.price) * NOTIONAL_W'(array_wdata.open);
  assign written_pending = NOTIONAL_W'(array_wdata.pending_price) * NOTIONAL_W'(array_wdata.pending_open);
  assign order_kept   = array_wdata.pending_larger ? (written_pending >= written_current) :
      (written_pending <= written_current);

  a_flag_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_we && !array_wdata.replace_pending |-> !array_wdata.pending_larger);

  a_flag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_we && array_wdata.replace_pending |-> order_kept);

  // ---------------------------------------------------------------------------
  // Self-trade levels of the written entry
  // ---------------------------------------------------------------------------
  if (STP_EN) begin : g_levels
    book_levels_t       written_levels;
    logic         [3:0] replace_stages;
    logic               replace8;

    assign written_levels = array_wword[ORDER_WORD_W-1:ENTRY_W];

    always_ff @(posedge clk) replace_stages <= {replace_stages[2:0], valid4 && kind4 == OP_REPLACE};

    assign replace8 = replace_stages[3];

    a_level_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        array_we |-> 32'(written_levels.current_level) < STP_LEVELS &&
        32'(written_levels.pending_level) < STP_LEVELS);

    a_pending_level_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        array_we && !array_wdata.replace_pending |-> written_levels.pending_level == '0);

    a_new_order_level :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        do_insert && rst_n
    ) |-> array_we && written_levels.current_level == $past(
        stp_level
    ));

    a_replace_level :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        do_write && replace8 && rst_n
    ) |-> array_we && written_levels.pending_level == $past(
        stp_level
    ));
  end

  // ---------------------------------------------------------------------------
  // Recorded firm and trader
  // ---------------------------------------------------------------------------
  // Each slot keeps the levels given to its new order at c5. A later write
  // must keep them, and an op that writes or removes the order must have
  // carried them at c4.
  logic [  FIRM_W-1:0] slot_firm     [N_ORDERS];
  logic [TRADER_W-1:0] slot_trader   [N_ORDERS];
  logic [  FIRM_W-1:0] given_firm    [     6:8];
  logic [TRADER_W-1:0] given_trader  [     6:8];
  logic [  FIRM_W-1:0] carried_firm  [     5:8];
  logic [TRADER_W-1:0] carried_trader[     5:8];

  always_ff @(posedge clk) begin
    given_firm[6]     <= level_firm;
    given_trader[6]   <= level_trader;
    carried_firm[5]   <= key_firm;
    carried_trader[5] <= key_trader;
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

  // Pair that the write in c9 must carry, registered here because $past of
  // an array element is not taken by every tool
  logic                new_written;
  logic                kept_written;
  logic [  FIRM_W-1:0] written_firm;
  logic [TRADER_W-1:0] written_trader;

  always_ff @(posedge clk) begin
    new_written    <= rst_n && do_insert;
    kept_written   <= rst_n && do_write && !insert;
    written_firm   <= do_insert ? given_firm[8] : slot_firm[remove_slot];
    written_trader <= do_insert ? given_trader[8] : slot_trader[remove_slot];
  end

  a_new_order_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_written |-> array_wdata.firm == written_firm && array_wdata.trader == written_trader);

  a_pair_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      kept_written |-> array_wdata.firm == written_firm && array_wdata.trader == written_trader);

  logic [  FIRM_W-1:0] carried_firm9;
  logic [TRADER_W-1:0] carried_trader9;
  logic [  FIRM_W-1:0] removed_firm;
  logic [TRADER_W-1:0] removed_trader;

  always_ff @(posedge clk) begin
    carried_firm9   <= carried_firm[8];
    carried_trader9 <= carried_trader[8];
    removed_firm    <= slot_firm[remove_slot];
    removed_trader  <= slot_trader[remove_slot];
  end

  a_pair_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
      kept_written || removed |->
      carried_firm9 == removed_firm && carried_trader9 == removed_trader);

  // ---------------------------------------------------------------------------
  // Walker probes and generated cancels
  // ---------------------------------------------------------------------------
  logic [6:0] probe_stages;
  logic [4:0] generated_stages;
  logic [4:0] cancel_stages;
  logic       probe8;
  logic       generated8;
  logic       cancel9;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_stages     <= '0;
      generated_stages <= '0;
      cancel_stages    <= '0;
    end else begin
      probe_stages     <= {probe_stages[5:0], probe_issue};
      generated_stages <= {generated_stages[3:0], valid4 && kind4 == OP_CANCEL && generated4};
      cancel_stages    <= {cancel_stages[3:0], valid4 && kind4 == OP_CANCEL};
    end
  end

  assign probe8     = probe_stages[5];
  assign generated8 = generated_stages[3];
  assign cancel9    = cancel_stages[4];

  a_probe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed |-> probe_result.valid == probe_stages[1]);

  a_probe_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !probe_result.valid |-> probe_result.found == '0);

  // Neither is charged to any risk unit
  a_key_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid4 && (kind4 == OP_PROBE || (kind4 == OP_CANCEL && generated4)) |-> !key_active);

  // A probe asks for no change whatever its commit
  a_probe_inert :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe8 |-> !insert && !remove && !write && !do_insert && !do_remove && !do_write);

  a_generated_keeps_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      generated8 |-> !insert && !remove && !do_insert && !do_remove);

  // Ways and CAM entries as committed up to the probe's c2, which is what the
  // shadows hold in its c3
  logic       [ CAM_DEPTH-1:0] cam_owned;
  order_key_t                  cam_owner      [CAM_DEPTH];
  logic       [PROBE_KEYS-1:0] expected_found;
  probe_key_t [PROBE_KEYS-1:0] expected_keys;
  logic       [PROBE_KEYS-1:0] probe_found_q;
  probe_key_t [PROBE_KEYS-1:0] probe_keys_q;
  logic                        probe_cam_q;
  logic       [BOOK_BKT_W-1:0] probe_book0_q;
  logic       [BOOK_BKT_W-1:0] probe_book1_q;
  logic                        probe_checked;
  logic       [PROBE_KEYS-1:0] key_agrees;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cam_owned <= '0;
    end else begin
      if (do_insert && insert_location.in_cam) cam_owned[insert_location.cam_entry] <= 1'b1;
      if (do_remove && remove_location.in_cam) cam_owned[remove_location.cam_entry] <= 1'b0;
    end
    if (do_insert && insert_location.in_cam) cam_owner[insert_location.cam_entry] <= commit_key;
  end

  always_ff @(posedge clk) begin
    probe_cam_q   <= probe_cam;
    probe_book0_q <= probe_book0;
    probe_book1_q <= probe_book1;
  end

  always_comb begin
    for (int w = 0; w < BOOK_WAYS; w++) begin
      expected_found[w]               = way_owned[{1'b0, probe_book0_q, BOOK_WAY_W'(w)}];
      expected_found[BOOK_WAYS+w]     = way_owned[{1'b1, probe_book1_q, BOOK_WAY_W'(w)}];
      expected_keys[w].port           = way_owner[{1'b0, probe_book0_q, BOOK_WAY_W'(w)}].port;
      expected_keys[w].coid           = way_owner[{1'b0, probe_book0_q, BOOK_WAY_W'(w)}].coid;
      expected_keys[BOOK_WAYS+w].port = way_owner[{1'b1, probe_book1_q, BOOK_WAY_W'(w)}].port;
      expected_keys[BOOK_WAYS+w].coid = way_owner[{1'b1, probe_book1_q, BOOK_WAY_W'(w)}].coid;
    end
    if (probe_cam_q) begin
      for (int e = 0; e < CAM_DEPTH; e++) begin
        expected_found[e]     = cam_owned[e];
        expected_keys[e].port = cam_owner[e].port;
        expected_keys[e].coid = cam_owner[e].coid;
      end
    end
  end

  always_ff @(posedge clk) begin
    probe_checked <= rst_n && swept && !sweep && probe_stages[0];
    probe_found_q <= expected_found;
    probe_keys_q  <= expected_keys;
  end

  for (genvar k = 0; k < PROBE_KEYS; k++) begin : g_probe_key
    assign key_agrees[k] = !probe_found_q[k] || probe_result.keys[k] == probe_keys_q[k];
  end

  a_probe_ways :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_checked |-> probe_result.found == probe_found_q);

  a_probe_keys :
  assert property (@(posedge clk) disable iff (!rst_n) probe_checked |-> &key_agrees);

  // A cancel, generated or not, rewrites its own word with cancel-pending set
  // and every other bit as it was last written
  logic [ORDER_WORD_W-1:0] slot_word[N_ORDERS];
  logic [ORDER_WORD_W-1:0] pending_word;

  always_ff @(posedge clk) begin
    if (array_we) slot_word[array_waddr] <= array_wword;
  end

  function automatic book_entry_t cancelled(input book_entry_t entry);
    book_entry_t result;
    result = entry;
    result.cancel_pending = 1'b1;
    return result;
  endfunction

  always_comb begin
    pending_word = slot_word[array_waddr];
    pending_word[ENTRY_W-1:0] = cancelled(pending_word[ENTRY_W-1:0]);
  end

  logic                    cancel_written;
  logic [ORDER_WORD_W-1:0] cancel_word;
  logic [ORDER_WORD_W-1:0] expected_word;

  always_ff @(posedge clk) begin
    cancel_written <= rst_n && array_we && cancel9;
    cancel_word    <= array_wword;
    expected_word  <= pending_word;
  end

  a_cancel_only_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_written |-> cancel_word == expected_word);

endmodule

bind pbr_order_book pbr_order_book_checker u_pbr_order_book_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .op_valid          (op_valid),
    .op_seq            (op.seq),
    .key_valid         (key_valid),
    .key_seq           (key.seq),
    .key_firm          (key.firm),
    .key_trader        (key.trader),
    .level_firm        (level_firm),
    .level_trader      (level_trader),
    .cost_valid        (cost_valid),
    .cost_seq          (cost.seq),
    .release_valid     (cost.release_valid),
    .book_fail         (book_fail),
    .commit_valid      (commit_valid),
    .commit            (commit),
    .sweep             (cfg.sweep),
    .probe_issue       (op_valid && op.kind == pbr_pkg::OP_PROBE),
    .probe_cam         (op.probe_cam),
    .probe_book0       (op.hash.book0),
    .probe_book1       (op.hash.book1),
    .probe_result      (probe_result),
    .key_active        (key.active),
    .valid4            (valid4),
    .kind4             (op4.kind),
    .generated4        (op4.generated),
    .fail4             (op4.fail),
    .key4              ({op4.port, op4.coid}),
    .near_valid        ({stage_valid[7], stage_valid[6], stage_valid[5]}),
    .near_modifies     ({stage_modifies[7], stage_modifies[6], stage_modifies[5]}),
    .near_key          ({stage_key[7], stage_key[6], stage_key[5]}),
    .do_insert         (do_insert),
    .do_remove         (do_remove),
    .insert_slot       (free_slot),
    .remove_slot       (stage_prior[8].slot),
    .do_write          (do_write),
    .insert            (stage_insert[8]),
    .remove            (stage_remove[8]),
    .write             (stage_write),
    .commit_key        (stage_key[8]),
    .commit_book0      (stage_book0[8]),
    .commit_book1      (stage_book1[8]),
    .insert_location   (alloc_location),
    .remove_location   (stage_prior[8].location),
    .commit_stage_valid(stage_valid[8]),
    .occupancy8        (occupancy8),
    .free_valid        (free_valid),
    .free_count        (free_count),
    .live_count        (live_count),
    .cam_valid         (cam_valid),
    .cam_key           (cam_key),
    .array_we          (array_we),
    .array_waddr       (array_waddr),
    .array_wdata       (array_wdata),
    .array_wword       (array_wword),
    .stp_level         (stp_level)
);
