// =============================================================================
// pbr_order_book.sv : live order index, order array and forwarding
// =============================================================================

module pbr_order_book
  import pbr_pkg::*;
  import pbr_book_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Op at c2
    input logic op_valid,
    input op_t  op,

    // Account, pair and recorded levels at c4
    output logic    key_valid,
    output cg_key_t key,

    // Firm and trader chosen for the op at c5
    input logic [  FIRM_W-1:0] level_firm,
    input logic [TRADER_W-1:0] level_trader,

    // Reservation and release at c7
    output logic     cost_valid,
    output cg_cost_t cost,

    // Book check bits at c8
    output check_map_t book_fail,

    // Read order result at c8
    output logic             order_found,
    output logic [3:0][63:0] order_data,

    // Walker probe result at c4
    output probe_result_t probe_result,

    // Commit at c8
    input logic commit_valid,
    input logic commit,

    // Self-trade level of the version added by the op in c8
    // Without the level table the level has no load
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [LEVEL_W-1:0] stp_level,
    /* verilator lint_on UNUSEDSIGNAL */

    // Init sweep
    pbr_cfg_if.unit cfg
);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  typedef logic [1:0][BOOK_WAYS-1:0] occupancy_t;

  // Helpers read only the fields they need
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fields_good(input op_t request);
    return (request.kind != OP_MALFORMED) && ((request.fail & (FIELD_MASK | 32'h1)) == '0);
  endfunction

  // An op that can change its order, and so forwards its result
  function automatic logic modifies(input op_t request);
    logic order_op;
    order_op = (request.kind == OP_NEW) || (request.kind == OP_CANCEL) || (request.kind == OP_REPLACE);
    return (order_op && fields_good(
        request
    )) || (request.kind == OP_REPORT && !request.fail[CHK_MALFORMED]);
  endfunction

  function automatic order_key_t key_of(input op_t request);
    order_key_t result;
    result.port = request.port;
    result.coid = request.coid;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic occupancy_t patch(input occupancy_t occupancy, input index_write_t update,
                                       input logic [BOOK_BKT_W-1:0] book0,
                                       input logic [BOOK_BKT_W-1:0] book1);
    occupancy_t result;
    result = occupancy;
    if (update.valid && (update.bucket == (update.bank ? book1 : book0))) begin
      result[update.bank][update.way] = update.set;
    end
    return result;
  endfunction

  function automatic logic [2:0] popcount(input logic [BOOK_WAYS-1:0] ways);
    logic [2:0] count;
    count = '0;
    for (int w = 0; w < BOOK_WAYS; w++) count = count + 3'(ways[w]);
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline state
  // ---------------------------------------------------------------------------
  // Stages are numbered by cycle. Ops in c8 to c11 are the forwarding
  // sources for the order record of a younger op in c4.
  localparam int unsigned SOURCE_FIRST = 8;
  localparam int unsigned SOURCE_LAST = 11;
  localparam int unsigned SOURCES = SOURCE_LAST - SOURCE_FIRST + 1;

  logic                             stage_valid         [           5:SOURCE_LAST];
  order_key_t                       stage_key           [           5:SOURCE_LAST];
  logic                             stage_modifies      [           5:SOURCE_LAST];
  logic           [ BOOK_BKT_W-1:0] stage_book0         [                     5:8];
  logic           [ BOOK_BKT_W-1:0] stage_book1         [                     5:8];
  logic                             stage_new           [                     5:8];
  logic                             stage_read          [                     5:8];
  book_status_t                     stage_prior         [           6:SOURCE_LAST];

  book_entry_t                      stage_entry         [SOURCE_FIRST:SOURCE_LAST];
  logic                             stage_live          [SOURCE_FIRST:SOURCE_LAST];
  logic                             stage_insert        [SOURCE_FIRST:SOURCE_LAST];
  logic                             stage_remove        [SOURCE_FIRST:SOURCE_LAST];
  logic                             stage_write;
  check_map_t                       stage_fail;
  logic                             stage_commit        [           9:SOURCE_LAST];
  book_location_t                   stage_alloc_location[           9:SOURCE_LAST];
  logic           [ORDER_IDX_W-1:0] stage_alloc_slot    [           9:SOURCE_LAST];

  // Write-back in c9
  index_write_t                     write_back;
  index_write_t                     write_back_previous;
  index_way_t                       write_back_way;
  logic                             array_we;
  logic           [ORDER_IDX_W-1:0] array_waddr;
  book_entry_t                      array_wdata;

  // Overflow CAM
  logic           [  CAM_DEPTH-1:0] cam_valid;
  order_key_t                       cam_key             [               CAM_DEPTH];
  logic           [ORDER_IDX_W-1:0] cam_slot            [               CAM_DEPTH];

  // Live orders and free slots
  logic           [     LIVE_W-1:0] live_count;
  // Head valid and free count are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             free_valid;
  logic           [ORDER_IDX_W-1:0] free_slot;
  logic                             free_pop;
  logic                             free_push;
  logic           [     LIVE_W-1:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // c2: index read
  // ---------------------------------------------------------------------------
  logic                             sweep_index;
  index_way_t                       index_rdata         [                       2] [BOOK_WAYS];

  assign sweep_index = cfg.sweep && (cfg.sweep_addr < SWEEP_W'(BOOK_BUCKETS));

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar w = 0; w < BOOK_WAYS; w++) begin : g_way
      logic                        we;
      logic       [BOOK_BKT_W-1:0] waddr;
      index_way_t                  wdata;

      always_comb begin
        if (sweep_index) begin
          we    = 1'b1;
          waddr = BOOK_BKT_W'(cfg.sweep_addr);
          wdata = '0;
        end else begin
          we = write_back.valid && (write_back.bank == 1'(b)) && (write_back.way == BOOK_WAY_W'(w));
          waddr = write_back.bucket;
          wdata = write_back_way;
        end
      end

      pbr_ram_1r1w #(
          .DEPTH(BOOK_BUCKETS),
          .WIDTH($bits(index_way_t))
      ) u_way (
          .clk  (clk),
          .we   (we),
          .waddr(waddr),
          .wdata(wdata),
          .re   (op_valid),
          .raddr(b ? op.hash.book1 : op.hash.book0),
          .rdata(index_rdata[b][w])
      );
    end
  end

  logic       valid3;
  op_t        op3;
  order_key_t key3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid3 <= 1'b0;
    end else begin
      valid3 <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    op3                 <= op;
    write_back_previous <= write_back;
  end

  assign key3 = key_of(op3);

  // ---------------------------------------------------------------------------
  // Walker probe
  // ---------------------------------------------------------------------------
  pbr_book_probe u_probe (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (op_valid),
      .op          (op),
      .write_back  (write_back),
      .write_key   (write_back_way.key),
      .index_rdata (index_rdata),
      .cam_valid   (cam_valid),
      .cam_key     (cam_key),
      .probe_result(probe_result)
  );

  // ---------------------------------------------------------------------------
  // c3: index compare and order array read
  // ---------------------------------------------------------------------------
  logic                             hit3;
  book_location_t                   location3;
  logic           [ORDER_IDX_W-1:0] slot3;
  occupancy_t                       occupancy3;
  logic           [    SOURCES-1:0] source_match3;

  always_comb begin
    hit3 = 1'b0;
    location3 = '0;
    slot3 = '0;
    for (int e = CAM_DEPTH - 1; e >= 0; e--) begin
      if (cam_valid[e] && cam_key[e] == key3) begin
        hit3                = 1'b1;
        location3           = '0;
        location3.in_cam    = 1'b1;
        location3.cam_entry = CAM_W'(e);
        slot3               = cam_slot[e];
      end
    end
    for (int b = 1; b >= 0; b--) begin
      for (int w = BOOK_WAYS - 1; w >= 0; w--) begin
        if (index_rdata[b][w].valid && index_rdata[b][w].key == key3) begin
          hit3           = 1'b1;
          location3      = '0;
          location3.bank = 1'(b);
          location3.way  = BOOK_WAY_W'(w);
          slot3          = index_rdata[b][w].slot;
        end
      end
    end
  end

  // Writes of this and the previous cycle missed the read
  always_comb begin
    occupancy_t raw;
    for (int b = 0; b < 2; b++) begin
      for (int w = 0; w < BOOK_WAYS; w++) begin
        raw[b][w] = index_rdata[b][w].valid;
      end
    end
    occupancy3 = patch(
      patch(
        raw, write_back_previous, op3.hash.book0, op3.hash.book1
      ),
      write_back,
      op3.hash.book0,
      op3.hash.book1
    );
  end

  // Same order in c7 to c10, which is c8 to c11 when the record is needed
  always_comb begin
    for (int d = 0; d < SOURCES; d++) begin
      source_match3[d] = stage_valid[SOURCE_FIRST-1+d] && stage_modifies[SOURCE_FIRST-1+d] &&
          (stage_key[SOURCE_FIRST-1+d] == key3);
    end
  end

  book_entry_t                    array_rdata;
  logic        [ORDER_WORD_W-1:0] array_wword;
  logic        [ORDER_WORD_W-1:0] array_rword;

  pbr_ram_1r1w #(
      .DEPTH(N_ORDERS),
      .WIDTH(ORDER_WORD_W)
  ) u_orders (
      .clk  (clk),
      .we   (array_we),
      .waddr(array_waddr),
      .wdata(array_wword),
      .re   (valid3),
      .raddr(slot3),
      .rdata(array_rword)
  );

  assign array_rdata = array_rword[ENTRY_W-1:0];

  logic                             valid4;
  op_t                              op4;
  logic                             hit4;
  book_location_t                   location4;
  logic           [ORDER_IDX_W-1:0] slot4;
  occupancy_t                       occupancy4;
  logic           [    SOURCES-1:0] source_match4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid4 <= 1'b0;
    end else begin
      valid4 <= valid3;
    end
  end

  always_ff @(posedge clk) begin
    op4           <= op3;
    hit4          <= hit3;
    location4     <= location3;
    slot4         <= slot3;
    occupancy4    <= occupancy3;
    source_match4 <= source_match3;
  end

  // ---------------------------------------------------------------------------
  // c4: order record after forwarding
  // ---------------------------------------------------------------------------
  // Status that an older op leaves behind, by its commit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic book_status_t resolve(
      input book_status_t prior, input logic live, input book_entry_t entry, input logic insert,
      input logic committed, input book_location_t new_location,
      input logic [ORDER_IDX_W-1:0] alloc_slot);
    book_status_t status;
    status = prior;
    if (committed) begin
      status.flags.live            = live;
      status.flags.replace_pending = entry.replace_pending;
      status.flags.cancel_pending  = entry.cancel_pending;
      if (insert) begin
        status.location = new_location;
        status.slot = alloc_slot;
      end
    end
    return status;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  book_status_t source_status[SOURCES];

  // The op in c8 has not committed yet. Its result is taken as if it commits,
  // which gives the right products either way, and c5 corrects the status.
  always_comb begin
    source_status[0] = resolve(
      stage_prior[SOURCE_FIRST],
      stage_live[SOURCE_FIRST],
      stage_entry[SOURCE_FIRST],
      1'b0,
      1'b1,
      '0,
      '0
    );
    for (int s = SOURCE_FIRST + 1; s <= SOURCE_LAST; s++) begin
      source_status[s-SOURCE_FIRST] = resolve(
        stage_prior[s],
        stage_live[s],
        stage_entry[s],
        stage_insert[s],
        stage_commit[s],
        stage_alloc_location[s],
        stage_alloc_slot[s]
      );
    end
  end

  book_status_t status4;
  book_entry_t  entry4;

  always_comb begin
    entry4                        = array_rdata;
    status4.flags.live            = hit4;
    status4.flags.replace_pending = array_rdata.replace_pending;
    status4.flags.cancel_pending  = array_rdata.cancel_pending;
    status4.location              = location4;
    status4.slot                  = slot4;
    for (int d = SOURCES - 1; d >= 0; d--) begin
      if (source_match4[d]) begin
        entry4  = stage_entry[SOURCE_FIRST+d];
        status4 = source_status[d];
      end
    end
    entry4.replace_pending = status4.flags.replace_pending;
    entry4.cancel_pending  = status4.flags.cancel_pending;
  end

  // Account, pair and recorded levels. A generated cancel carries no order
  // fields of its own and takes them all from the record, the pair buckets
  // included, because the pair table matches an op to the older ops in its
  // window by account and symbol and expects the buckets of that pair.
  logic generated4;

  assign generated4 = (op4.kind == OP_CANCEL) && op4.generated;

  always_comb begin
    key         = '0;
    key.seq     = op4.seq;
    key.account = op4.account;
    key.session = op4.session;
    key.sym_key = op4.sym_key;
    key.side    = op4.side;
    key.pair0   = op4.hash.pair0;
    key.pair1   = op4.hash.pair1;
    if (op4.kind == OP_REPORT) begin
      key.active  = !op4.fail[CHK_MALFORMED] && status4.flags.live;
      key.account = key.active ? entry4.account : '0;
      key.firm    = key.active ? entry4.firm : '0;
      key.trader  = key.active ? entry4.trader : '0;
      key.session = key.active ? entry4.session : '0;
      key.sym_key = key.active ? entry4.sym_key : '0;
      key.side    = key.active ? entry4.side : SIDE_E_BUY;
      key.pair0   = key.active ? entry4.pair0 : '0;
      key.pair1   = key.active ? entry4.pair1 : '0;
    end else begin
      key.active = ((op4.kind == OP_NEW) || (op4.kind == OP_REPLACE)) && fields_good(op4);
      if (((op4.kind == OP_REPLACE) || (op4.kind == OP_CANCEL)) && fields_good(
              op4
          ) && status4.flags.live) begin
        key.firm   = entry4.firm;
        key.trader = entry4.trader;
      end
      if (generated4) begin
        key.session = status4.flags.live ? entry4.session : '0;
        key.account = status4.flags.live ? entry4.account : '0;
        key.sym_key = status4.flags.live ? entry4.sym_key : '0;
        key.side    = status4.flags.live ? entry4.side : SIDE_E_BUY;
        key.pair0   = status4.flags.live ? entry4.pair0 : '0;
        key.pair1   = status4.flags.live ? entry4.pair1 : '0;
      end
    end
  end

  assign key_valid = valid4;

  // ---------------------------------------------------------------------------
  // c5: status correction
  // ---------------------------------------------------------------------------
  book_status_t status4_q;
  logic         near5;
  book_status_t status5;

  always_ff @(posedge clk) begin
    status4_q <= status4;
    near5     <= source_match4[0];
  end

  // The op that was in c8 is in c9 now, with its commit known
  assign status5 = near5 ? source_status[1] : status4_q;

  // ---------------------------------------------------------------------------
  // Self-trade levels, forwarded and written with the entry
  // ---------------------------------------------------------------------------
  book_levels_t levels4;
  // Without the level table the lifecycle levels are constant and unread
  /* verilator lint_off UNUSEDSIGNAL */
  book_levels_t life_levels;
  /* verilator lint_on UNUSEDSIGNAL */

  if (STP_EN) begin : g_levels
    logic         stage_replace   [                     5:8];
    book_levels_t stage_levels    [SOURCE_FIRST:SOURCE_LAST];
    book_levels_t levels8;
    book_levels_t source_levels   [                 SOURCES];
    book_levels_t array_rlevels;
    book_levels_t array_wlevels;
    logic         select_current4;
    logic         select_pending4;

    always_ff @(posedge clk) begin
      stage_replace[5] <= (op4.kind == OP_REPLACE);
      for (int s = 6; s <= 8; s++) stage_replace[s] <= stage_replace[s-1];
      stage_levels[SOURCE_FIRST]   <= life_levels;
      stage_levels[SOURCE_FIRST+1] <= levels8;
      for (int s = SOURCE_FIRST + 2; s <= SOURCE_LAST; s++) stage_levels[s] <= stage_levels[s-1];
    end

    // The op in c8 takes the level of the version that it adds, as if it
    // commits, like the rest of its entry
    always_comb begin
      levels8 = stage_levels[8];
      if (stage_insert[8]) levels8.current_level = stp_level;
      if (stage_write && stage_replace[8]) levels8.pending_level = stp_level;
    end

    always_comb begin
      for (int s = SOURCE_FIRST; s <= SOURCE_LAST; s++)
      source_levels[s-SOURCE_FIRST] = stage_levels[s];
    end

    // The fresh level enters last, through one select made from registers
    assign select_current4 = source_match4[0] && stage_insert[8];
    assign select_pending4 = source_match4[0] && stage_write && stage_replace[8];

    always_comb begin
      levels4 = array_rlevels;
      for (int d = SOURCES - 1; d >= 0; d--) begin
        if (source_match4[d]) levels4 = source_levels[d];
      end
      if (select_current4) levels4.current_level = stp_level;
      if (select_pending4) levels4.pending_level = stp_level;
    end

    always_ff @(posedge clk) array_wlevels <= levels8;

    assign array_rlevels = array_rword[ORDER_WORD_W-1:ENTRY_W];
    assign array_wword   = {array_wlevels, array_wdata};
  end else begin : g_no_levels
    assign levels4     = '0;
    assign array_wword = array_wdata;
  end

  // ---------------------------------------------------------------------------
  // Lifecycle arithmetic, c4 to c7
  // ---------------------------------------------------------------------------
  logic        life_valid;
  check_map_t  life_fail;
  book_entry_t life_entry;
  logic        life_live;
  logic        life_insert;
  logic        life_remove;
  logic        life_write;

  pbr_lifecycle u_lifecycle (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid4),
      .in_op       (op4),
      .in_entry    (entry4),
      .in_levels   (levels4),
      .status      (status5.flags),
      .level_firm  (level_firm),
      .level_trader(level_trader),
      .out_valid   (life_valid),
      .cost        (cost),
      .book_fail   (life_fail),
      .next_entry  (life_entry),
      .next_levels (life_levels),
      .next_live   (life_live),
      .insert      (life_insert),
      .remove      (life_remove),
      .write       (life_write)
  );

  assign cost_valid = life_valid;

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 5; s <= SOURCE_LAST; s++) stage_valid[s] <= 1'b0;
    end else begin
      stage_valid[5] <= valid4;
      for (int s = 6; s <= SOURCE_LAST; s++) stage_valid[s] <= stage_valid[s-1];
    end
  end

  always_ff @(posedge clk) begin
    stage_key[5] <= key_of(op4);
    stage_modifies[5] <= modifies(op4);
    stage_book0[5] <= op4.hash.book0;
    stage_book1[5] <= op4.hash.book1;
    stage_new[5] <= (op4.kind == OP_NEW) && fields_good(op4);
    stage_read[5] <= (op4.kind == OP_CONTROL) && (op4.ctl == CTL_READ_ORDER);
    for (int s = 6; s <= SOURCE_LAST; s++) begin
      stage_key[s] <= stage_key[s-1];
      stage_modifies[s] <= stage_modifies[s-1];
    end
    for (int s = 6; s <= 8; s++) begin
      stage_book0[s] <= stage_book0[s-1];
      stage_book1[s] <= stage_book1[s-1];
      stage_new[s]   <= stage_new[s-1];
      stage_read[s]  <= stage_read[s-1];
    end

    stage_prior[6] <= status5;
    for (int s = 7; s <= SOURCE_LAST; s++) stage_prior[s] <= stage_prior[s-1];

    stage_entry[SOURCE_FIRST]  <= life_entry;
    stage_live[SOURCE_FIRST]   <= life_live;
    stage_insert[SOURCE_FIRST] <= life_insert;
    stage_remove[SOURCE_FIRST] <= life_remove;
    stage_write                <= life_write;
    stage_fail                 <= life_fail;
    for (int s = SOURCE_FIRST + 1; s <= SOURCE_LAST; s++) begin
      stage_entry[s]  <= stage_entry[s-1];
      stage_live[s]   <= stage_live[s-1];
      stage_insert[s] <= stage_insert[s-1];
      stage_remove[s] <= stage_remove[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Bucket occupancy, c4 to c8
  // ---------------------------------------------------------------------------
  occupancy_t   occupancy5;
  occupancy_t   occupancy6;
  occupancy_t   occupancy7;
  occupancy_t   occupancy8;
  occupancy_t   occupancy7_now;
  index_write_t pending_write;
  logic         take;

  assign occupancy7_now = patch(occupancy7, write_back, stage_book0[7], stage_book1[7]);

  always_ff @(posedge clk) begin
    occupancy5 <= patch(occupancy4, write_back, op4.hash.book0, op4.hash.book1);
    occupancy6 <= patch(occupancy5, write_back, stage_book0[5], stage_book1[5]);
    occupancy7 <= patch(occupancy6, write_back, stage_book0[6], stage_book1[6]);
    // Both outcomes of the op ahead are ready, and its commit picks one
    occupancy8 <= take ? patch(
        occupancy7_now, pending_write, stage_book0[7], stage_book1[7]
    ) : occupancy7_now;
  end

  // ---------------------------------------------------------------------------
  // c8: allocation and decision
  // ---------------------------------------------------------------------------
  book_location_t       alloc_location;
  logic                 full8;
  logic                 bucket0_full;
  logic                 bucket1_full;
  logic                 live_full;
  logic           [2:0] count0;
  logic           [2:0] count1;

  assign bucket0_full = &occupancy8[0];
  assign bucket1_full = &occupancy8[1];
  assign live_full    = (live_count == LIVE_W'(N_ORDERS));
  assign full8        = live_full || (bucket0_full && bucket1_full && (&cam_valid));
  assign count0       = popcount(occupancy8[0]);
  assign count1       = popcount(occupancy8[1]);

  // Emptier bucket first, bank 0 on a tie, the CAM only when both are full
  always_comb begin
    alloc_location = '0;
    if (!bucket0_full || !bucket1_full) begin
      alloc_location.bank = bucket0_full || (!bucket1_full && (count1 < count0));
      for (int w = BOOK_WAYS - 1; w >= 0; w--) begin
        if (!occupancy8[alloc_location.bank][w]) alloc_location.way = BOOK_WAY_W'(w);
      end
    end else begin
      alloc_location.in_cam = 1'b1;
      for (int e = CAM_DEPTH - 1; e >= 0; e--) begin
        if (!cam_valid[e]) alloc_location.cam_entry = CAM_W'(e);
      end
    end
  end

  always_comb begin
    book_fail = '0;
    if (stage_valid[8]) begin
      book_fail = stage_fail;
      book_fail[CHK_BOOK_FULL] = stage_new[8] && full8;
    end
  end

  // Read order result
  always_comb begin
    order_found = stage_valid[8] && stage_read[8] && stage_prior[8].flags.live;
    order_data  = '0;
    if (order_found) begin
      order_data[0]        = 64'(signed'(stage_entry[8].price));
      order_data[1][31:0]  = 32'(stage_entry[8].open + stage_entry[8].filled);
      order_data[1][63:32] = 32'(stage_entry[8].filled);
      order_data[2]        = 64'(signed'(stage_entry[8].pending_price));
      order_data[3][31:0]  = 32'(stage_entry[8].pending_total);
      order_data[3][32]    = stage_entry[8].replace_pending;
      order_data[3][33]    = stage_entry[8].cancel_pending;
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  logic do_insert;
  logic do_remove;
  logic do_write;
  logic insert_way;
  logic remove_way;

  assign take       = stage_valid[8] && commit_valid && commit;
  assign do_insert  = take && stage_insert[8] && !full8;
  assign do_remove  = take && stage_remove[8];
  assign do_write   = take && stage_write && !(stage_insert[8] && full8);

  assign insert_way = stage_insert[8] && !full8 && !alloc_location.in_cam;
  assign remove_way = stage_remove[8] && !stage_prior[8].location.in_cam;

  always_comb begin
    pending_write.valid  = insert_way || remove_way;
    pending_write.bank   = insert_way ? alloc_location.bank : stage_prior[8].location.bank;
    pending_write.way    = insert_way ? alloc_location.way : stage_prior[8].location.way;
    pending_write.bucket = pending_write.bank ? stage_book1[8] : stage_book0[8];
    pending_write.set    = insert_way;
  end

  // Write-back registers for c9
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_back.valid <= 1'b0;
      array_we <= 1'b0;
    end else begin
      write_back.valid <= take && pending_write.valid;
      array_we <= do_write;
    end
  end

  always_ff @(posedge clk) begin
    write_back.bank         <= pending_write.bank;
    write_back.bucket       <= pending_write.bucket;
    write_back.way          <= pending_write.way;
    write_back.set          <= pending_write.set;
    write_back_way.valid    <= pending_write.set;
    write_back_way.key      <= stage_key[8];
    write_back_way.slot     <= free_slot;
    array_waddr             <= stage_insert[8] ? free_slot : stage_prior[8].slot;
    array_wdata             <= stage_entry[8];

    stage_commit[9]         <= take;
    stage_alloc_location[9] <= alloc_location;
    stage_alloc_slot[9]     <= free_slot;
    for (int s = 10; s <= SOURCE_LAST; s++) begin
      stage_commit[s]         <= stage_commit[s-1];
      stage_alloc_location[s] <= stage_alloc_location[s-1];
      stage_alloc_slot[s]     <= stage_alloc_slot[s-1];
    end
  end

  // Overflow CAM, written at the commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cam_valid <= '0;
    end else begin
      if (do_insert && alloc_location.in_cam) cam_valid[alloc_location.cam_entry] <= 1'b1;
      if (do_remove && stage_prior[8].location.in_cam)
        cam_valid[stage_prior[8].location.cam_entry] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (do_insert && alloc_location.in_cam) begin
      cam_key[alloc_location.cam_entry]  <= stage_key[8];
      cam_slot[alloc_location.cam_entry] <= free_slot;
    end
  end

  // Live count
  // Both neighbours are formed from the register alone and kept, so the late
  // commit only selects between them.
  (* keep *)logic [LIVE_W-1:0] live_plus;
  (* keep *)logic [LIVE_W-1:0] live_minus;

  assign live_plus  = live_count + 1'b1;
  assign live_minus = live_count - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_count <= '0;
    end else begin
      if (do_insert) live_count <= live_plus;
      else if (do_remove) live_count <= live_minus;
    end
  end

  // ---------------------------------------------------------------------------
  // Free slots
  // ---------------------------------------------------------------------------
  assign free_pop  = do_insert;
  assign free_push = do_remove;

  pbr_book_free_list u_free_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep     (cfg.sweep),
      .sweep_addr(cfg.sweep_addr),
      .head_valid(free_valid),
      .head_slot (free_slot),
      .pop       (free_pop),
      .push      (free_push),
      .push_slot (stage_prior[8].slot),
      .free_count(free_count)
  );

endmodule
