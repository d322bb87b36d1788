// =============================================================================
// pbr_audit.sv : audit record generator
// =============================================================================

module pbr_audit
  import pbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decisions and report outcomes at c9
    pbr_chan_if.tap verdict,

    // Limit write, kill and symbol events from control
    pbr_chan_if.dst evt,

    // Audit stream
    output logic               m_tvalid,
    input  logic               m_tready,
    output logic [AUDIT_W-1:0] m_tdata,

    // One pulse per credited record that has left the buffer
    output logic audit_credit
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned LANE_W = 64;
  localparam int unsigned LANES = AUDIT_W / LANE_W;
  localparam int unsigned EVENT_SLOTS = 2;
  localparam int unsigned PREFETCH_DEPTH = 2;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned ADDR_W = $clog2(AUDIT_DEPTH);
  localparam int unsigned STORED_W = $clog2(AUDIT_DEPTH + 1);

  typedef logic [LANES-1:0][LANE_W-1:0] record_t;

  // ---------------------------------------------------------------------------
  // Record formats
  // ---------------------------------------------------------------------------
  // Control results are not recorded
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_t decision_record(input verdict_t v);
    record_t               r;
    logic    [LANE_W+31:0] amount;
    logic                  is_report;
    is_report   = (v.kind == OP_REPORT);
    amount      = (LANE_W + 32)'(is_report ? v.released : v.notional);
    r           = '0;

    r[0][7:0]   = is_report ? AUD_REPORT : AUD_DECISION;
    r[0][15:8]  = is_report ? 8'(v.rpt) : 8'(v.kind);
    r[0][23:16] = 8'(v.port);
    r[0][31:24] = 8'(v.session);
    r[0][63:32] = v.seq;

    r[1]        = v.now;

    r[2][47:32] = 16'(v.account);
    r[2][55:48] = 8'(v.side);
    if (!is_report) begin
      r[2][31:0]  = v.fail;
      r[2][60:56] = reason_code(v.fail);
      r[2][63]    = v.approve;
    end

    r[3]        = v.sym_key;

    r[4][31:0]  = v.coid;
    r[4][63:32] = 32'(v.qty);

    r[5]        = LANE_W'($signed(v.price));

    r[6]        = amount[LANE_W-1:0];
    r[7][31:0]  = amount[LANE_W+:32];
    if (is_report) begin
      r[7][39:32] = 8'(v.rpt);
      r[7][41:40] = v.rpt_outcome;
    end else begin
      r[7][43:32] = 12'(v.trader);
      r[7][46:44] = v.credit_fail;
      r[7][51:48] = v.rate_fail;
      r[7][54:52] = v.short_fail;
      r[7][57:55] = v.kill_fail;
      r[7][63:58] = 6'(v.firm);
    end
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Generated cancel that committed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_t gen_cancel_record(input verdict_t v);
    record_t r;
    r                    = '0;
    r[0][7:0]            = AUD_GEN_CANCEL;
    r[0][15:8]           = 8'(v.kind);
    r[0][23:16]          = 8'(v.port);
    r[0][31:24]          = 8'(v.session);
    r[0][63:32]          = v.seq;
    r[1]                 = v.now;
    r[2][KILL_KINDS-1:0] = v.cancel_scope;
    r[2][47:32]          = 16'(v.account);
    r[2][55:48]          = 8'(v.side);
    r[2][63]             = 1'b1;
    r[3]                 = v.sym_key;
    r[4][31:0]           = v.coid;
    r[7][43:32]          = 12'(v.trader);
    r[7][63:58]          = 6'(v.firm);
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lane 2 takes the index (or kill scope) and lane 3 the first event word
  // (symbol key or kill value). A limit write fills lanes 4 to 6, a symbol
  // record lane 4.
  function automatic record_t event_record(input audit_evt_t e);
    record_t r;
    logic    limit_write;
    limit_write = (e.kind == AUD_LIMIT_WRITE);
    r           = '0;
    r[0][7:0]   = e.kind;
    r[0][15:8]  = limit_write ? 8'(e.table_id) : 8'h00;
    r[0][63:32] = e.seq_first;
    r[1]        = e.now;
    r[2][31:0]  = e.index;
    r[3]        = e.data[0+:LANE_W];
    if (limit_write || e.kind == AUD_SYMBOL) begin
      r[4] = e.data[LANE_W+:LANE_W];
    end
    if (limit_write) begin
      r[5] = e.data[2*LANE_W+:LANE_W];
      r[6] = e.data[3*LANE_W+:LANE_W];
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Credited records in RAM
  // ---------------------------------------------------------------------------
  logic                           store;
  record_t                        store_record;
  logic    [          ADDR_W-1:0] write_addr;
  logic    [          ADDR_W-1:0] read_addr;
  logic    [        STORED_W-1:0] stored;
  logic                           fetch;
  logic                           fetch_pending;
  record_t                        fetch_data;
  logic    [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic                           prefetch_take;

  // A generated cancel is recorded only when it commits. Probes are never
  // recorded.
  logic                           verdict_generated;

  assign verdict_generated = verdict.data.generated && (verdict.data.kind == OP_CANCEL);
  assign store = verdict.valid && (verdict.data.kind inside {OP_NEW, OP_CANCEL, OP_REPLACE,
                                                             OP_MALFORMED, OP_REPORT})
              && (!verdict_generated || verdict.data.approve);

  assign store_record = verdict_generated ? gen_cancel_record(
      verdict.data
  ) : decision_record(
      verdict.data
  );

  // Read ahead only while the prefetch buffer, less the record leaving now, has
  // room for the word in flight and the new one.
  logic [PREFETCH_COUNT_W:0] prefetch_claimed;

  assign prefetch_claimed = (PREFETCH_COUNT_W + 1)'(prefetch_count)
                          + (PREFETCH_COUNT_W + 1)'(fetch_pending)
                          - (PREFETCH_COUNT_W + 1)'(prefetch_take);
  assign fetch = (stored != '0) && (prefetch_claimed < (PREFETCH_COUNT_W + 1)'(PREFETCH_DEPTH));

  function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] addr);
    return (addr == ADDR_W'(AUDIT_DEPTH - 1)) ? '0 : addr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addr    <= '0;
      read_addr     <= '0;
      stored        <= '0;
      fetch_pending <= 1'b0;
    end else begin
      if (store) write_addr <= next_addr(write_addr);
      if (fetch) read_addr <= next_addr(read_addr);
      stored        <= stored + STORED_W'(store) - STORED_W'(fetch);
      fetch_pending <= fetch;
    end
  end

  pbr_ram_1r1w #(
      .DEPTH(AUDIT_DEPTH),
      .WIDTH(AUDIT_W)
  ) u_record_ram (
      .clk  (clk),
      .we   (store),
      .waddr(write_addr),
      .wdata(store_record),
      .re   (fetch),
      .raddr(read_addr),
      .rdata(fetch_data)
  );

  // ---------------------------------------------------------------------------
  // Prefetch and event buffers
  // ---------------------------------------------------------------------------
  logic       prefetch_valid;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic       prefetch_room;
  /* verilator lint_on UNUSEDSIGNAL */
  record_t    prefetch_head;
  logic       event_valid;
  logic       event_take;
  audit_evt_t event_head;
  logic       event_room;

  pbr_fifo #(
      .T    (record_t),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_pending),
      .in_ready (prefetch_room),
      .in_data  (fetch_data),
      .out_valid(prefetch_valid),
      .out_ready(prefetch_take),
      .out_data (prefetch_head),
      .count    (prefetch_count)
  );

  pbr_fifo #(
      .T    (audit_evt_t),
      .DEPTH(EVENT_SLOTS)
  ) u_event_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (evt.valid && evt.ready),
      .in_ready (event_room),
      .in_data  (evt.data),
      .out_valid(event_valid),
      .out_ready(event_take),
      .out_data (event_head),
      // Ready follows the free entries, so the fill is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign evt.ready = rst_n && event_room;

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  // Events go first. They are rare, and a credited record that waits behind
  // one only lengthens the credit loop.
  logic    out_valid;
  logic    out_load;
  logic    out_credited;
  record_t out_record;

  // Valid is gated by reset, because the output register clears only at the
  // edge that samples reset
  assign m_tvalid      = rst_n && out_valid;
  assign out_load      = !m_tvalid || m_tready;
  assign event_take    = out_load && event_valid;
  assign prefetch_take = out_load && !event_valid && prefetch_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid    <= 1'b0;
      out_credited <= 1'b0;
    end else if (out_load) begin
      out_valid    <= event_valid || prefetch_valid;
      out_credited <= !event_valid && prefetch_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (event_take) begin
      out_record <= event_record(event_head);
    end else if (prefetch_take) begin
      out_record <= prefetch_head;
    end
  end

  assign m_tdata = out_record;

  // ---------------------------------------------------------------------------
  // Credit return
  // ---------------------------------------------------------------------------
  // A generated cancel that did not commit leaves no record, but the
  // sequencer took a credit for it. Such credits are owed and returned in
  // cycles when no credited record leaves, because the return is one pulse
  // per cycle. They hold no buffer entry, so the delay only slows issue.
  logic                record_credit;
  logic                owe;
  logic [STORED_W-1:0] owed;
  logic                owed_return;

  assign record_credit = m_tvalid && m_tready && out_credited;
  assign owe           = verdict.valid && verdict_generated && !verdict.data.approve;
  assign owed_return   = (owed != '0) && !record_credit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + STORED_W'(owe) - STORED_W'(owed_return);
    end
  end

  assign audit_credit = record_credit || owed_return;

endmodule
