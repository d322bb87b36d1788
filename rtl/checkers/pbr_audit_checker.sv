// =============================================================================
// pbr_audit_checker.sv : audit buffer and stream assertions
// =============================================================================

module pbr_audit_checker
  import pbr_pkg::*;
#(
    parameter int unsigned STORED_W         = 5,
    parameter int unsigned PREFETCH_COUNT_W = 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            verdict_valid,
    input logic                            verdict_ready,
    input op_kind_e                        verdict_kind,
    input logic                            verdict_generated,
    input logic                            verdict_approve,
    input logic                            store,
    input logic     [         AUDIT_W-1:0] store_record,
    input logic     [        STORED_W-1:0] stored,
    input logic                            fetch_pending,
    input logic     [PREFETCH_COUNT_W-1:0] prefetch_count,
    input logic                            out_credited,
    input logic     [        STORED_W-1:0] owed,
    input logic                            audit_credit,
    input logic                            prefetch_room,
    input logic                            event_ready,
    input logic                            m_tvalid,
    input logic                            m_tready,
    input logic     [         AUDIT_W-1:0] m_tdata
);

  // Verdict tap never stalls
  a_verdict_ready :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> verdict_ready);

  // Credits bound the record RAM
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) store |-> stored < STORED_W'(AUDIT_DEPTH));

  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_pending |-> prefetch_room);

  // Closed in reset
  a_event_closed :
  assert property (@(posedge clk) !rst_n |-> !event_ready);

  a_stream_closed :
  assert property (@(posedge clk) !rst_n |-> !m_tvalid);

  // Stream rules
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && !m_tready |=> m_tvalid && $stable(
      m_tdata
  ));

  // Only decision, report and event kinds leave
  a_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid |-> m_tdata[7:0] inside {AUD_DECISION, AUD_REPORT, AUD_LIMIT_WRITE, AUD_KILL,
                                        AUD_SYMBOL, AUD_GEN_CANCEL});

  // A probe leaves no record. A generated cancel leaves its own kind of
  // record when it commits and none otherwise.
  a_no_probe_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_kind == OP_PROBE |-> !store);

  a_generated_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_generated |->
      store == verdict_approve && (!store || store_record[7:0] == AUD_GEN_CANCEL));

  a_generated_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      store && store_record[7:0] == AUD_GEN_CANCEL |-> verdict_generated);

  // Every credit the sequencer took comes back once: credited records still
  // held, and owed credits of generated cancels that did not commit
  logic [STORED_W+1:0] credits_out;
  logic                takes_credit;

  assign takes_credit = verdict_valid && (store || (verdict_generated && !verdict_approve));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_out <= '0;
    end else begin
      credits_out <= credits_out + (STORED_W + 2)'(takes_credit) - (STORED_W + 2)'(audit_credit);
    end
  end

  a_credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      credits_out == (STORED_W + 2)'(stored) + (STORED_W + 2)'(fetch_pending)
                   + (STORED_W + 2)'(prefetch_count) + (STORED_W + 2)'(m_tvalid && out_credited)
                   + (STORED_W + 2)'(owed));

  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= STORED_W'(AUDIT_DEPTH));

  // Bucket field of a decision follows RATE
  localparam int unsigned RATE_BIT = 2 * 64 + CHK_RATE;
  localparam int unsigned RATE_FIELD = 7 * 64 + 48;

  a_rate_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tdata[7:0] == AUD_DECISION |->
      (m_tdata[RATE_FIELD+:4] != '0) == m_tdata[RATE_BIT]);

  // Short-sale parts follow SHORT_SALE in a decision and are 0 elsewhere
  localparam int unsigned SHORT_BIT = 2 * 64 + CHK_SHORT_SALE;
  localparam int unsigned SHORT_FIELD = 7 * 64 + 52;
  localparam int unsigned SHORT_W = $bits(short_map_t);

  a_short_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tdata[7:0] == AUD_DECISION |->
      (m_tdata[SHORT_FIELD+:SHORT_W] != '0) == m_tdata[SHORT_BIT]);

  a_short_field_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tdata[7:0] != AUD_DECISION |-> m_tdata[SHORT_FIELD+:SHORT_W] == '0);

  // Credit and kill details follow CREDIT and KILL_ACCOUNT in a decision
  localparam int unsigned CREDIT_BIT = 2 * 64 + CHK_CREDIT;
  localparam int unsigned KILL_BIT = 2 * 64 + CHK_KILL_ACCOUNT;
  localparam int unsigned CREDIT_FIELD = 7 * 64 + 44;
  localparam int unsigned KILL_FIELD = 7 * 64 + 55;
  localparam int unsigned HIER_W = $bits(hier_map_t);

  a_credit_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tdata[7:0] == AUD_DECISION |->
      (m_tdata[CREDIT_FIELD+:HIER_W] != '0) == m_tdata[CREDIT_BIT]);

  a_kill_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tdata[7:0] == AUD_DECISION |->
      (m_tdata[KILL_FIELD+:HIER_W] != '0) == m_tdata[KILL_BIT]);

  // A malformed frame, a field error or an unknown order names no trader or
  // firm
  localparam int unsigned TRADER_FIELD = 7 * 64 + 32;
  localparam int unsigned FIRM_FIELD = 7 * 64 + 58;
  localparam int unsigned FIELD_BITS = 2 * 64;
  localparam int unsigned UNKNOWN_BIT = 2 * 64 + CHK_UNKNOWN_ID;

  a_no_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tdata[7:0] == AUD_DECISION &&
      (m_tdata[FIELD_BITS+:6] != '0 || m_tdata[UNKNOWN_BIT]) |->
      m_tdata[TRADER_FIELD+:12] == '0 && m_tdata[FIRM_FIELD+:6] == '0);

  // A report record carries its type and outcome alone in lane 7
  localparam int unsigned REPORT_UNUSED = 7 * 64 + 42;

  a_report_lane7 :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_tvalid && m_tdata[7:0] == AUD_REPORT |-> m_tdata[REPORT_UNUSED+:22] == '0);

endmodule

bind pbr_audit pbr_audit_checker #(
    .STORED_W        (STORED_W),
    .PREFETCH_COUNT_W(PREFETCH_COUNT_W)
) u_pbr_audit_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .verdict_valid    (verdict.valid),
    .verdict_ready    (verdict.ready),
    .verdict_kind     (verdict.data.kind),
    .verdict_generated(verdict_generated),
    .verdict_approve  (verdict.data.approve),
    .store            (store),
    .store_record     (store_record),
    .stored           (stored),
    .fetch_pending    (fetch_pending),
    .prefetch_count   (prefetch_count),
    .out_credited     (out_credited),
    .owed             (owed),
    .audit_credit     (audit_credit),
    .prefetch_room    (prefetch_room),
    .event_ready      (evt.ready),
    .m_tvalid         (m_tvalid),
    .m_tready         (m_tready),
    .m_tdata          (m_tdata)
);
