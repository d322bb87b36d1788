// =============================================================================
// tb_side_link.sv : two side links over a faulty channel with resets
// =============================================================================

module tb_side_link;

  import pbr_link_pkg::*;

  localparam longint WATCHDOG_CYCLES = 3000000;
  localparam int unsigned CHANNEL_ROOM = 48;
  localparam int unsigned SETTLE_CYCLES = 20000;
  // Mean delivery bound under single-flit faults, in core cycles, for a
  // link clock period of 3600. It scales with the slower link clock.
  localparam int unsigned MEAN_LATENCY_BOUND = 300;
  localparam int unsigned RESTORE_CYCLES = 24;

  typedef struct {
    longint             tag;
    link_kind_e         kind;
    logic [EPOCH_W-1:0] epoch;
    longint             cycle;
  } sent_t;

  typedef struct {
    logic [FLIT_W-1:0] flit;
    longint            due;
  } in_flight_t;

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  int unsigned       core_period   [2];
  int unsigned       link_period   [2];
  logic        [1:0] clk = '0;
  logic        [1:0] link_clk = '0;
  logic        [1:0] rst_n;
  logic        [1:0] link_rst_n;
  logic              phy_link_up;

  for (genvar chip = 0; chip < 2; chip++) begin : g_clocks
    // Periods are set at time 0 by the sequence below
    initial begin
      #1;
      #(core_period[chip] / (3 + chip));
      forever #(core_period[chip] / 2) clk[chip] = ~clk[chip];
    end
    initial begin
      #1;
      #(link_period[chip] / (5 + chip));
      forever #(link_period[chip] / 2) link_clk[chip] = ~link_clk[chip];
    end
  end

  // ---------------------------------------------------------------------------
  // Two chips
  // ---------------------------------------------------------------------------
  logic         [        1:0] phy_tx_valid;
  logic         [        1:0] phy_tx_ready;
  logic         [ FLIT_W-1:0] phy_tx_flit        [2];
  logic         [        1:0] phy_rx_valid;
  logic         [ FLIT_W-1:0] phy_rx_flit        [2];
  logic         [        1:0] send_valid;
  logic         [        1:0] send_ready;
  link_op_t                   send_op            [2];
  logic         [EPOCH_W-1:0] send_epoch         [2];
  logic         [        1:0] receive_valid;
  logic         [        1:0] receive_ready;
  link_op_t                   receive_op         [2];
  logic         [        1:0] phy_up;
  logic         [        1:0] established;
  logic         [EPOCH_W-1:0] epoch              [2];
  logic         [        1:0] fresh;
  logic         [        1:0] peer_fresh;
  logic         [        1:0] deny_valid;
  logic         [        1:0] restore_busy;
  link_op_t                   deny               [2];
  link_events_t               events             [2];
  logic         [TIMER_W-1:0] replay_timeout;
  logic         [TIMER_W-1:0] keepalive_interval;
  logic         [TIMER_W-1:0] init_retry;

  for (genvar chip = 0; chip < 2; chip++) begin : g_chip
    pbr_side_link dut (
        .clk                (clk[chip]),
        .rst_n              (rst_n[chip]),
        .link_clk           (link_clk[chip]),
        .link_rst_n         (link_rst_n[chip]),
        .phy_link_up        (phy_link_up),
        .phy_tx_valid       (phy_tx_valid[chip]),
        .phy_tx_ready       (phy_tx_ready[chip]),
        .phy_tx_flit        (phy_tx_flit[chip]),
        .phy_rx_valid       (phy_rx_valid[chip]),
        .phy_rx_flit        (phy_rx_flit[chip]),
        .replay_timeout     (replay_timeout),
        .keepalive_interval (keepalive_interval),
        .init_retry         (init_retry),
        .send_valid         (send_valid[chip]),
        .send_ready         (send_ready[chip]),
        .send_op            (send_op[chip]),
        .send_epoch         (send_epoch[chip]),
        .receive_valid      (receive_valid[chip]),
        .receive_ready      (receive_ready[chip]),
        .receive_op         (receive_op[chip]),
        .void_walk_active   (peer_fresh[chip]),
        .restore_in_pipeline(restore_busy[chip]),
        .phy_up             (phy_up[chip]),
        .epoch_established  (established[chip]),
        .epoch              (epoch[chip]),
        .fresh              (fresh[chip]),
        .peer_fresh         (peer_fresh[chip]),
        .deny_valid         (deny_valid[chip]),
        .deny               (deny[chip]),
        .events             (events[chip])
    );
  end

  // ---------------------------------------------------------------------------
  // Channel: delays, corrupts, loses, inserts and repeats single flits
  // ---------------------------------------------------------------------------
  in_flight_t  channel        [2] [$];
  longint      last_due       [2];
  int unsigned delay_cycles;
  int unsigned fault_permille;
  bit          blackhole;
  int          faults         [2] [5];

  // Signals driven in one clock domain each are kept local, because a
  // nonblocking write to one element of an array written from two clocks is
  // scheduled by Verilator as a write of the whole array
  for (genvar source = 0; source < 2; source++) begin : g_channel
    localparam int Target = 1 - source;

    logic              tx_ready;
    logic              rx_valid;
    logic [FLIT_W-1:0] rx_flit;

    assign phy_tx_ready[source] = tx_ready;
    assign phy_rx_valid[Target] = rx_valid;
    assign phy_rx_flit[Target]  = rx_flit;

    always @(posedge link_clk[source]) begin
      tx_ready <= channel[source].size() < CHANNEL_ROOM;
      if (!phy_link_up) begin
        channel[source].delete();
      end else if (phy_tx_valid[source] && phy_tx_ready[source] && !blackhole) begin
        logic [FLIT_W-1:0] flit;
        int unsigned fault;
        longint due;
        flit  = phy_tx_flit[source];
        fault = 0;
        if ($urandom_range(999) < fault_permille) fault = $urandom_range(1, 4);
        faults[source][fault]++;
        due = $time + longint'(delay_cycles) * link_period[source];
        if (due < last_due[source]) due = last_due[source];
        last_due[source] = due;
        case (fault)
          1: ;
          2: begin
            for (int unsigned flip = $urandom_range(1, 3); flip > 0; flip--) begin
              flit[$urandom_range(FLIT_W-1)] ^= 1'b1;
            end
            channel[source].push_back('{flit: flit, due: due});
          end
          3: begin
            channel[source].push_back('{flit: {$urandom, $urandom}, due: due});
            channel[source].push_back('{flit: flit, due: due});
          end
          4: begin
            channel[source].push_back('{flit: flit, due: due});
            channel[source].push_back('{flit: flit, due: due});
          end
          default: channel[source].push_back('{flit: flit, due: due});
        endcase
      end
    end

    always @(posedge link_clk[Target]) begin
      rx_valid <= 1'b0;
      if (phy_link_up && channel[source].size() > 0 && channel[source][0].due <= $time) begin
        in_flight_t head;
        head = channel[source].pop_front();
        rx_valid <= 1'b1;
        rx_flit  <= head.flit;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cores: traffic, void walks and the scoreboard
  // ---------------------------------------------------------------------------
  // Sent frames by source and by stream (source * 2 + stream): the receive
  // queue, and DENY, which the link layer passes on as it arrives
  sent_t                     sent               [4] [$];
  longint                    next_tag;
  int unsigned               send_percent;
  int unsigned               ready_percent;
  bit                        probe              [2];
  bit                        hold_receive       [2];
  int unsigned               walk_minimum;
  int                        errors;
  longint                    delivered          [2];
  longint                    discarded          [2];
  longint                    protocol_errors;
  longint                    replays;
  longint                    crc_errors;
  longint                    flits_dropped;
  longint                    epochs_new;
  longint                    epochs_resumed;
  longint                    not_ready_in_reset;
  longint                    cycle;
  longint                    latency_sum;
  longint                    latency_count;
  longint                    latency_bound;
  bit                        measuring;
  logic        [EPOCH_W-1:0] void_done_epoch    [2];

  function automatic link_op_t make_op(link_kind_e kind, longint tag);
    link_op_t op;
    op.kind   = kind;
    op.level  = LINK_LEVEL_W'($urandom_range(2));
    op.index  = LINK_INDEX_W'($urandom);
    op.amount = LINK_AMOUNT_W'(tag);
    return op;
  endfunction

  function automatic int stream_of(link_kind_e kind);
    return (kind == KIND_DENY) ? 1 : 0;
  endfunction

  // Frames of the source's epoch come out in order on each stream, each
  // once, and only in that epoch. An earlier frame of the same epoch left
  // behind is a loss. Frames of another epoch that were passed are dead,
  // because the source emptied its queues when its epoch changed.
  task automatic take(int source, link_op_t op, logic [EPOCH_W-1:0] receiver_epoch);
    int                 found;
    int                 queue;
    logic [EPOCH_W-1:0] found_epoch;
    queue = source * 2 + stream_of(op.kind);
    found = -1;
    for (int position = 0; position < sent[queue].size(); position++) begin
      if (sent[queue][position].tag == longint'(op.amount)) begin
        found = position;
        break;
      end
    end
    if (found < 0) begin
      $error("chip %0d delivered tag %0d, never sent or delivered before", 1 - source, op.amount);
      errors++;
      return;
    end
    found_epoch = sent[queue][found].epoch;
    if (found_epoch != receiver_epoch || sent[queue][found].kind != op.kind) begin
      $error("chip %0d delivered tag %0d of epoch %0d as %s in epoch %0d", 1 - source, op.amount,
             found_epoch, op.kind.name(), receiver_epoch);
      errors++;
    end
    for (int position = 0; position < found; position++) begin
      if (sent[queue][0].epoch == found_epoch) begin
        $error("chip %0d lost tag %0d of epoch %0d before tag %0d", 1 - source, sent[queue][0].tag,
               found_epoch, op.amount);
        errors++;
      end
      void'(sent[queue].pop_front());
      discarded[source]++;
    end
    if (measuring) begin
      latency_sum += cycle - sent[queue][0].cycle;
      latency_count++;
    end
    void'(sent[queue].pop_front());
    delivered[source]++;
  endtask

  for (genvar chip = 0; chip < 2; chip++) begin : g_core
    localparam int Peer = 1 - chip;

    logic                      core_send_valid;
    link_op_t                  core_send_op;
    logic        [EPOCH_W-1:0] core_send_epoch;
    logic                      core_receive_ready;
    logic        [EPOCH_W-1:0] walk_epoch;
    int unsigned               walk_left;
    bit                        walk_done;
    bit                        fresh_seen;
    logic        [EPOCH_W-1:0] done_epoch;
    int unsigned               restore_cycles;

    assign send_valid[chip]      = core_send_valid;
    assign send_op[chip]         = core_send_op;
    assign send_epoch[chip]      = core_send_epoch;
    assign receive_ready[chip]   = core_receive_ready;
    assign void_done_epoch[chip] = done_epoch;
    assign restore_busy[chip]    = restore_cycles != 0;

    initial done_epoch = '0;

    always @(posedge clk[chip]) begin
      if (!rst_n[chip]) begin
        // A frame offered in reset must wait
        if (send_ready[chip]) not_ready_in_reset++;
        core_send_valid    <= probe[chip];
        core_send_op       <= make_op(KIND_DENY, 0);
        core_send_epoch    <= epoch[chip];
        core_receive_ready <= 1'b1;
        walk_epoch         <= '0;
        walk_done          <= 1'b0;
        fresh_seen         <= 1'b1;
        restore_cycles     <= 0;
      end else begin
        // A RESTORE taken from the queue stays in the pipeline for a while
        if (core_receive_ready && receive_valid[chip] && receive_op[chip].kind == KIND_RESTORE) begin
          restore_cycles <= RESTORE_CYCLES;
        end else if (restore_cycles != 0) begin
          restore_cycles <= restore_cycles - 1;
        end

        // Sent frames, other than VOID_DONE, with the epoch of the moment
        if (core_send_valid && send_ready[chip] && core_send_op.kind != KIND_VOID_DONE) begin
          sent_t entry;
          entry.tag   = longint'(core_send_op.amount);
          entry.kind  = core_send_op.kind;
          entry.epoch = core_send_epoch;
          entry.cycle = cycle;
          sent[chip*2+stream_of(core_send_op.kind)].push_back(entry);
        end

        if (core_send_valid && send_ready[chip] && core_send_op.kind == KIND_VOID_DONE) begin
          done_epoch <= core_send_epoch;
        end

        // A chip stops being fresh only after its peer's VOID_DONE of the epoch
        if (fresh_seen && !fresh[chip] && void_done_epoch[Peer] != epoch[chip]) begin
          $error("chip %0d stopped being fresh in epoch %0d without VOID_DONE", chip, epoch[chip]);
          errors++;
        end
        fresh_seen <= fresh[chip];

        if (!core_send_valid || send_ready[chip]) begin
          link_kind_e kind;
          core_send_valid <= 1'b0;
          core_send_epoch <= epoch[chip];
          if (peer_fresh[chip] && (walk_epoch != epoch[chip] || !walk_done)) begin
            // Void walk: a few RESTOREs, then VOID_DONE
            if (walk_epoch != epoch[chip]) begin
              walk_epoch <= epoch[chip];
              walk_left = $urandom_range(3, walk_minimum);
              walk_done <= 1'b0;
            end
            core_send_valid <= 1'b1;
            if (walk_left > 0) begin
              walk_left--;
              core_send_op <= make_op(KIND_RESTORE, next_tag);
              next_tag++;
            end else begin
              core_send_op <= make_op(KIND_VOID_DONE, 0);
              walk_done <= 1'b1;
            end
          end else if (established[chip] && !fresh[chip] && !peer_fresh[chip] && $urandom_range(
                  99
              ) < send_percent) begin
            unique case ($urandom_range(
                2
            ))
              0: kind = KIND_REQUEST;
              1: kind = KIND_GRANT;
              default: kind = KIND_DENY;
            endcase
            core_send_valid <= 1'b1;
            core_send_op    <= make_op(kind, next_tag);
            next_tag++;
          end
        end

        core_receive_ready <= !hold_receive[chip] && $urandom_range(99) < ready_percent;
        if (receive_valid[chip] && core_receive_ready) take(Peer, receive_op[chip], epoch[chip]);
        if (deny_valid[chip]) take(Peer, deny[chip], epoch[chip]);

        protocol_errors += events[chip].protocol_error;
        replays += events[chip].replay;
        crc_errors += events[chip].crc_error;
        flits_dropped += events[chip].flit_dropped;
        epochs_new += events[chip].epoch_new;
        epochs_resumed += events[chip].epoch_resumed;
        if (events[chip].protocol_error) begin
          $error("chip %0d counted a protocol error", chip);
          errors++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control outputs known once the first resets have ended
  // ---------------------------------------------------------------------------
  // A run without a random start begins every flop at X, so this shows that
  // reset alone brings each output to a known value. Kinds and frames are
  // checked only with their valid bits.
  bit outputs_checked;

  for (genvar chip = 0; chip < 2; chip++) begin : g_known
    always @(posedge clk[chip]) begin
      if (outputs_checked) begin
        if ($isunknown(
                {
                  send_ready[chip],
                  receive_valid[chip],
                  phy_up[chip],
                  established[chip],
                  epoch[chip],
                  fresh[chip],
                  peer_fresh[chip],
                  deny_valid[chip]
                }
            )) begin
          $error("chip %0d has an unknown control output", chip);
          errors++;
        end
        if ($isunknown(
                {
                  events[chip].frame_sent,
                  events[chip].frame_accepted,
                  events[chip].replay,
                  events[chip].crc_error,
                  events[chip].flit_dropped,
                  events[chip].frame_dropped,
                  events[chip].send_stale,
                  events[chip].nak_sent,
                  events[chip].nak_received,
                  events[chip].protocol_error,
                  events[chip].epoch_new,
                  events[chip].epoch_resumed
                }
            ) || (events[chip].frame_sent && $isunknown(
                events[chip].sent_kind
            )) || (events[chip].frame_accepted && $isunknown(
                events[chip].accepted_kind
            ))) begin
          $error("chip %0d has an unknown event", chip);
          errors++;
        end
        if ((receive_valid[chip] && $isunknown(
                receive_op[chip]
            )) || (deny_valid[chip] && $isunknown(
                deny[chip]
            ))) begin
          $error("chip %0d passed an unknown frame", chip);
          errors++;
        end
      end
    end

    always @(posedge link_clk[chip]) begin
      if (outputs_checked && ($isunknown(
              phy_tx_valid[chip]
          ) || (phy_tx_valid[chip] && $isunknown(
              phy_tx_flit[chip]
          )))) begin
        $error("chip %0d has an unknown PHY output", chip);
        errors++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Disturbances
  // ---------------------------------------------------------------------------
  task automatic core_reset(int chip, int unsigned cycles);
    probe[chip] = 1'b1;
    @(negedge clk[chip]) rst_n[chip] = 1'b0;
    repeat (cycles) @(negedge clk[chip]);
    rst_n[chip] = 1'b1;
    probe[chip] = 1'b0;
  endtask

  task automatic link_reset(int chip, int unsigned cycles);
    @(negedge link_clk[chip]) link_rst_n[chip] = 1'b0;
    repeat (cycles) @(negedge link_clk[chip]);
    link_rst_n[chip] = 1'b1;
  endtask

  task automatic link_down(int unsigned cycles);
    @(negedge link_clk[0]) phy_link_up = 1'b0;
    repeat (cycles) @(negedge link_clk[0]);
    phy_link_up = 1'b1;
  endtask

  // Both chips hold one epoch, with every walk done, within a bound
  task automatic settle(string after);
    int unsigned waited;
    waited = 0;
    while (!(established == 2'b11 && epoch[0] == epoch[1] && fresh == 2'b00 &&
             peer_fresh == 2'b00) && waited < SETTLE_CYCLES) begin
      @(posedge clk[0]);
      waited++;
    end
    if (waited == SETTLE_CYCLES) begin
      $error("no common epoch %0d cycles after %s: up %b epochs %0d %0d fresh %b peer fresh %b",
             SETTLE_CYCLES, after, established, epoch[0], epoch[1], fresh, peer_fresh);
      errors++;
    end
  endtask

  // The peer's core resets while this chip has taken VOID_DONE and its
  // RESTOREs still wait in the receive queue, so that a new epoch starts
  // inside the few cycles in which the chip is fresh after VOID_DONE
  task automatic void_window(int chip, int unsigned round);
    int unsigned waited;
    hold_receive[chip] = 1;
    walk_minimum = 1;
    core_reset(chip, $urandom_range(1, 20));
    waited = 0;
    while (!(events[chip].frame_accepted && events[chip].accepted_kind == KIND_VOID_DONE) &&
           waited < SETTLE_CYCLES) begin
      @(posedge clk[chip]);
      waited++;
    end
    if (waited == SETTLE_CYCLES || !fresh[chip]) begin
      $error("void window %0d: chip %0d %s", round, chip,
             fresh[chip] ? "never took VOID_DONE" : "was not fresh after VOID_DONE");
      errors++;
    end
    repeat ($urandom_range(0, 20)) @(posedge clk[chip]);
    core_reset(1 - chip, $urandom_range(1, 20));
    waited = 0;
    while (!events[chip].epoch_new && waited < SETTLE_CYCLES) begin
      @(posedge clk[chip]);
      waited++;
    end
    if (waited == SETTLE_CYCLES) begin
      $error("void window %0d: no new epoch at chip %0d", round, chip);
      errors++;
    end
    hold_receive[chip] = 0;
    walk_minimum = 0;
    settle($sformatf("void window %0d of chip %0d", round, chip));
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk[0]);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  string                     test_name;
  int unsigned               rounds;
  logic        [EPOCH_W-1:0] epoch_before;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
    core_period[0] = 2778;
    core_period[1] = 2778;
    if (!$value$plusargs("link_period0=%d", link_period[0])) link_period[0] = 2778;
    if (!$value$plusargs("link_period1=%d", link_period[1])) link_period[1] = 3600;
    delay_cycles       = 20;
    fault_permille     = 0;
    send_percent       = 30;
    ready_percent      = 70;
    replay_timeout     = 400;
    keepalive_interval = 40;
    init_retry         = 200;
    next_tag           = 1;
    errors             = 0;
    protocol_errors    = 0;
    not_ready_in_reset = 0;
    probe              = '{0, 0};
    hold_receive       = '{0, 0};
    walk_minimum       = 0;
    blackhole          = 0;
    measuring          = 0;
    cycle              = 0;
    latency_sum        = 0;
    latency_count      = 0;
    phy_link_up        = 1'b1;
    outputs_checked    = 1'b0;
    rst_n              = '0;
    link_rst_n         = '0;
    last_due           = '{0, 0};
    #(30 * 4000);
    link_rst_n = '1;
    #(7 * 2778);
    rst_n = '1;
    @(posedge clk[0]);
    @(posedge clk[1]);
    outputs_checked = 1'b1;
    settle("the first reset");
    run(5000);

    latency_bound = MEAN_LATENCY_BOUND * longint'(link_period[0] > link_period[1] ?
                                                   link_period[0] : link_period[1]) / 3600;
    if (latency_bound < MEAN_LATENCY_BOUND) latency_bound = MEAN_LATENCY_BOUND;

    // Faults on single flits, with a replay timeout long enough that the
    // mean delay shows whether NAKs start the replays
    fault_permille = (test_name == "clean") ? 0 : 5;
    replay_timeout = 3000;
    latency_sum    = 0;
    latency_count  = 0;
    measuring      = 1;
    run(20000);
    measuring      = 0;
    replay_timeout = 400;
    settle("single-flit faults");
    $display("mean delivery %0d cycles over %0d frames with faults", latency_sum / latency_count,
             latency_count);
    if (latency_sum > latency_count * latency_bound) begin
      $error("mean delivery %0d cycles, bound %0d", latency_sum / latency_count, latency_bound);
      errors++;
    end

    // A slow core fills the receive queue, so frames wait for credits
    ready_percent = 2;
    run(10000);
    ready_percent = 70;
    run(2000);

    // A frame lost with nothing behind it comes back by the replay timer
    send_percent = 0;
    run(2000);
    blackhole    = 1;
    send_percent = 100;
    run(3);
    send_percent = 0;
    run(200);
    blackhole = 0;
    run(3000);
    settle("a lost frame with nothing behind it");
    for (int source = 0; source < 2; source++) begin
      for (int stream = 0; stream < 2; stream++) begin
        for (int position = 0; position < sent[source*2+stream].size(); position++) begin
          if (sent[source*2+stream][position].epoch == epoch[1-source]) begin
            $error("tag %0d of chip %0d lost with nothing behind it was never replayed",
                   sent[source*2+stream][position].tag, source);
            errors++;
          end
        end
      end
    end
    send_percent = 30;

    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned pick;
      int chip;
      chip = $urandom_range(1);
      if (test_name == "link") pick = $urandom_range(0, 1);
      else if (test_name == "core") pick = 2;
      else if (test_name == "void_window") pick = 3;
      else if (test_name == "power_up") pick = 4;
      else pick = $urandom_range(0, 2);
      run($urandom_range(200, 3000));
      epoch_before = epoch[0];
      unique case (pick)
        0: begin
          // Many flits of the round that follows are lost or damaged
          link_down($urandom_range(1, 400));
          fault_permille = 150;
          run(600);
          fault_permille = (test_name == "clean") ? 0 : 5;
          settle($sformatf("link down %0d", round));
          if (epoch[0] != epoch_before) begin
            $error("link down %0d changed the epoch from %0d to %0d", round, epoch_before,
                   epoch[0]);
            errors++;
          end
        end
        1: begin
          link_reset(chip, $urandom_range(1, 20));
          settle($sformatf("link-domain reset of chip %0d", chip));
          if (epoch[0] != epoch_before) begin
            $error("link-domain reset %0d changed the epoch from %0d to %0d", round, epoch_before,
                   epoch[0]);
            errors++;
          end
        end
        3: begin
          void_window(chip, round);
          if (epoch[0] == epoch_before) begin
            $error("core resets in void window %0d kept epoch %0d", round, epoch_before);
            errors++;
          end
        end
        4: begin
          // Both domains of one chip, as at power-up, with the PHY up
          fork
            link_reset(chip, $urandom_range(1, 20));
            core_reset(chip, $urandom_range(1, 20));
          join
          settle($sformatf("power-up of chip %0d", chip));
          if (epoch[0] == epoch_before) begin
            $error("power-up of chip %0d kept epoch %0d", chip, epoch_before);
            errors++;
          end
        end
        default: begin
          core_reset(chip, $urandom_range(1, 20));
          settle($sformatf("core reset of chip %0d", chip));
          if (epoch[0] == epoch_before) begin
            $error("core reset of chip %0d kept epoch %0d", chip, epoch_before);
            errors++;
          end
        end
      endcase
    end

    // Quiet: traffic drains and every frame of the last epoch arrives
    fault_permille = 0;
    run(5000);
    send_percent = 0;
    run(5000);
    settle("the quiet phase");
    for (int source = 0; source < 2; source++) begin
      for (int stream = 0; stream < 2; stream++) begin
        for (int position = 0; position < sent[source*2+stream].size(); position++) begin
          if (sent[source*2+stream][position].epoch == epoch[1-source]) begin
            $error("tag %0d of chip %0d in epoch %0d never delivered",
                   sent[source*2+stream][position].tag, source,
                   sent[source*2+stream][position].epoch);
            errors++;
          end
        end
      end
    end
    if (not_ready_in_reset != 0) begin
      $error("a frame was taken in core reset %0d times", not_ready_in_reset);
      errors++;
    end
    if (delivered[0] + delivered[1] < 2000) begin
      $error("only %0d frames delivered", delivered[0] + delivered[1]);
      errors++;
    end
    if (test_name != "clean" && (replays == 0 || crc_errors == 0 || flits_dropped == 0)) begin
      $error("faults not exercised: %0d replays, %0d CRC errors, %0d flits dropped", replays,
             crc_errors, flits_dropped);
      errors++;
    end
    $display("delivered %0d and %0d, discarded with their epoch %0d and %0d", delivered[0],
             delivered[1], discarded[0], discarded[1]);
    $display("epochs new %0d resumed %0d, replays %0d, CRC errors %0d, flits dropped %0d",
             epochs_new, epochs_resumed, replays, crc_errors, flits_dropped);
    if (errors == 0) $display("TEST PASSED tb_side_link %s", test_name);
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint cycles;
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge clk[0]);
      cycles++;
      cycle = cycles;
    end
    $error("watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
