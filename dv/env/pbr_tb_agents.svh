// =============================================================================
// pbr_tb_agents.svh : stream drivers, sinks and monitors
// =============================================================================

typedef enum int {
  READY_ALWAYS,
  READY_RANDOM,
  READY_STALLS,
  READY_NEVER
} ready_mode_e;

typedef class pbr_tb_scoreboard;

// -----------------------------------------------------------------------------
// Strategy port driver
// -----------------------------------------------------------------------------
class pbr_tb_port_driver;
  virtual pbr_tb_axis_if vif;
  virtual pbr_tb_sys_if  sys;
  pbr_tb_scoreboard      scoreboard;
  int unsigned           port;
  pbr_tb_frame           queue          [$];
  int unsigned           gap_percent         = 30;
  int unsigned           gap_max             = 6;
  bit                    back_to_back;
  bit                    busy;
  bit                    abort;
  int unsigned           beats_accepted;
  longint unsigned       beats_taken;

  function new(int unsigned port, virtual pbr_tb_axis_if vif, virtual pbr_tb_sys_if sys);
    this.port = port;
    this.vif  = vif;
    this.sys  = sys;
  endfunction

  function void idle();
    vif.valid <= 1'b0;
    vif.data  <= '0;
    vif.keep  <= '0;
    vif.last  <= 1'b0;
    vif.id    <= '0;
  endfunction

  function void send(pbr_tb_frame frame);
    frame.port = port;
    queue.push_back(frame);
  endfunction

  function void flush();
    queue.delete();
  endfunction

  // A ready seen while reset is asserted is no transfer
  function bit taken();
    return vif.ready === 1'b1 && sys.rst_n === 1'b1;
  endfunction

  task run();
    pbr_tb_frame frame;
    int unsigned gap;
    idle();
    forever begin
      while (queue.size() == 0) begin
        busy  = 0;
        abort = 0;
        @(posedge vif.clk);
        idle();
      end
      busy  = 1;
      frame = queue.pop_front();
      gap   = frame.idle_before;
      if (!back_to_back && gap == 0 && ($urandom_range(99) < gap_percent))
        gap = $urandom_range(gap_max, 1);
      repeat (gap) begin
        idle();
        @(posedge vif.clk);
      end
      foreach (frame.beats[b]) begin
        vif.valid <= 1'b1;
        vif.data  <= frame.beats[b];
        vif.keep  <= frame.keeps[b];
        vif.last  <= frame.lasts[b];
        do @(posedge vif.clk); while (!taken() && !abort);
        if (abort) break;
        beats_taken++;
        beats_accepted = b + 1;
        if (b == 0) frame.first_cycle = sys.cycle;
        if (b == frame.beats.size() - 1) begin
          frame.last_cycle = sys.cycle;
          frame.last_tod   = sys.tod;
          beats_accepted   = 0;
          scoreboard.frame_sent(frame);
        end
      end
      if (abort) begin
        queue.delete();
        abort = 0;
        beats_accepted = 0;
      end
      if (queue.size() == 0) idle();
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Record driver for the reference and report streams
// -----------------------------------------------------------------------------
class pbr_tb_record_driver;
  virtual pbr_tb_record_if vif;
  virtual pbr_tb_sys_if    sys;
  pbr_tb_scoreboard        scoreboard;
  bit                      is_report;
  pbr_tb_report            reports       [$];
  pbr_tb_ref_update        updates       [$];
  int unsigned             gap_percent        = 50;
  bit                      busy;
  bit                      abort;
  longint unsigned         records_taken;

  function new(bit is_report, virtual pbr_tb_record_if vif, virtual pbr_tb_sys_if sys);
    this.is_report = is_report;
    this.vif = vif;
    this.sys = sys;
  endfunction

  function void idle();
    vif.valid <= 1'b0;
    vif.data  <= '0;
  endfunction

  function void flush();
    reports.delete();
    updates.delete();
  endfunction

  function bit taken();
    return vif.ready === 1'b1 && sys.rst_n === 1'b1;
  endfunction

  function int unsigned pending_count();
    return is_report ? reports.size() : updates.size();
  endfunction

  task run();
    idle();
    forever begin
      while (pending_count() == 0) begin
        busy  = 0;
        abort = 0;
        @(posedge vif.clk);
        idle();
      end
      busy = 1;
      if ($urandom_range(99) < gap_percent) begin
        idle();
        @(posedge vif.clk);
      end

      // A reset in the gap flushes the queue
      if (pending_count() == 0) continue;
      vif.valid <= 1'b1;
      if (is_report) vif.data <= 512'(reports[0].pack());
      else vif.data <= 512'(updates[0].pack());
      do @(posedge vif.clk); while (!taken() && !abort);
      if (abort) begin
        flush();
        abort = 0;
      end else if (is_report) begin
        pbr_tb_report report = reports.pop_front();
        records_taken++;
        report.accept_cycle = sys.cycle;
        scoreboard.report_sent(report);
      end else begin
        pbr_tb_ref_update update = updates.pop_front();
        records_taken++;
        update.accept_cycle = sys.cycle;
        update.accept_tod   = sys.tod;
        scoreboard.reference_sent(update);
      end
      if (pending_count() == 0) idle();
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// Ready driver of one output stream
// -----------------------------------------------------------------------------
class pbr_tb_sink;
  ready_mode_e mode = READY_ALWAYS;
  int unsigned ready_percent = 60;
  int unsigned stall_left;
  int unsigned run_left;

  function bit next_ready();
    case (mode)
      READY_ALWAYS: return 1'b1;
      READY_RANDOM: return $urandom_range(99) < ready_percent;
      READY_NEVER:  return 1'b0;
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          return 1'b0;
        end
        if (run_left > 0) begin
          run_left--;
          return 1'b1;
        end
        stall_left = $urandom_range(200, 20);
        run_left   = $urandom_range(100, 10);
        return 1'b0;
      end
    endcase
  endfunction
endclass

// -----------------------------------------------------------------------------
// Response and session stream monitors
// -----------------------------------------------------------------------------
class pbr_tb_axis_monitor;
  virtual pbr_tb_axis_if vif;
  virtual pbr_tb_sys_if  sys;
  pbr_tb_scoreboard      scoreboard;
  pbr_tb_sink            sink;
  int unsigned           index;
  bit                    is_session;
  int unsigned           beats_seen;

  function new(bit is_session, int unsigned index, virtual pbr_tb_axis_if vif,
               virtual pbr_tb_sys_if sys);
    this.is_session = is_session;
    this.index = index;
    this.vif = vif;
    this.sys = sys;
    sink = new();
  endfunction

  task run();
    logic [63:0] beats[$];
    bit framing_ok = 1;
    int unsigned tid = 0;
    longint first_cycle = 0;
    longint valid_cycle = -1;
    bit stalled = 0;
    vif.ready <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (sys.rst_n === 1'b1 && vif.valid === 1'b1 && valid_cycle < 0) begin
        valid_cycle = sys.cycle;
        stalled = (vif.ready !== 1'b1);
        scoreboard.coverage.sample_output(is_session ? STREAM_SESSION : STREAM_RESPONSE, stalled);
      end
      if (sys.rst_n !== 1'b1) begin
        beats.delete();
        beats_seen  = 0;
        framing_ok  = 1;
        valid_cycle = -1;
      end else if (vif.valid === 1'b1 && vif.ready === 1'b1) begin
        if (beats.size() == 0) begin
          first_cycle = sys.cycle;
          tid = 32'(vif.id);
        end
        if (vif.keep !== 8'hFF || (is_session && vif.id !== 4'(tid))) framing_ok = 0;
        beats.push_back(vif.data);
        beats_seen = beats.size();
        if (vif.last === 1'b1) begin
          if (is_session) deliver_copy(beats, tid, framing_ok, first_cycle, valid_cycle);
          else deliver_response(beats, framing_ok, first_cycle, valid_cycle, stalled);
          beats.delete();
          beats_seen  = 0;
          framing_ok  = 1;
          valid_cycle = -1;
        end
      end
      vif.ready <= sink.next_ready();
    end
  endtask

  function void deliver_copy(logic [63:0] beats[$], int unsigned tid, bit framing_ok,
                             longint first_cycle, longint valid_cycle);
    pbr_tb_copy copy = new();
    copy.valid_cycle = valid_cycle;
    copy.session = index;
    copy.tid = tid;
    copy.beats = beats;
    copy.framing_ok = framing_ok;
    copy.first_cycle = first_cycle;
    scoreboard.copy_seen(copy);
  endfunction

  function void deliver_response(logic [63:0] beats[$], bit framing_ok, longint first_cycle,
                                 longint valid_cycle, bit stalled);
    pbr_tb_response response = new();
    response.port = index;
    response.framing_ok = framing_ok && beats.size() == 2;
    response.first_cycle = first_cycle;
    response.valid_cycle = valid_cycle;
    response.stalled = stalled;
    response.status = beats[0][7:0];
    response.reason = beats[0][15:8];
    response.message_type = beats[0][23:16];
    response.spare = beats[0][31:24];
    response.seq = beats[0][63:32];
    if (beats.size() > 1) begin
      response.client_order_id = beats[1][31:0];
      response.fail = beats[1][63:32];
    end
    scoreboard.response_seen(response);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Audit stream monitor
// -----------------------------------------------------------------------------
class pbr_tb_audit_monitor;
  virtual pbr_tb_record_if vif;
  virtual pbr_tb_sys_if    sys;
  pbr_tb_scoreboard        scoreboard;
  pbr_tb_sink              sink;

  function new(virtual pbr_tb_record_if vif, virtual pbr_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
    sink = new();
  endfunction

  // Records count as waited from a stall until the stream next runs empty
  task run();
    bit draining = 0;
    vif.ready <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (sys.rst_n !== 1'b1 || vif.valid !== 1'b1) draining = 0;
      else if (vif.ready !== 1'b1) draining = 1;
      if (sys.rst_n === 1'b1 && vif.valid === 1'b1 && vif.ready === 1'b1) begin
        pbr_tb_audit record = new();
        record.raw = vif.data;
        record.cycle = sys.cycle;
        record.waited = draining;
        scoreboard.audit_seen(record);
      end
      vif.ready <= sink.next_ready();
    end
  endtask
endclass

// -----------------------------------------------------------------------------
// AXI4-Lite master
// -----------------------------------------------------------------------------
class pbr_tb_axil_master;
  virtual pbr_tb_axil_if        vif;
  virtual pbr_tb_sys_if         sys;
  semaphore                     lock;
  logic                  [31:0] shadow          [SHADOW_WORDS];
  longint                       last_resp_cycle;

  // Cycle in which the last write's address and data were both taken
  longint                       last_accept_cycle;
  int unsigned                  timeout                         = 200000;

  function new(virtual pbr_tb_axil_if vif, virtual pbr_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
    lock = new(1);
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.rready  <= 1'b0;
  endfunction

  task write(logic [15:0] addr, logic [31:0] data, output logic [1:0] response_code,
             input logic [3:0] strobe = 4'hF);
    bit aw_done = 0;
    bit w_done = 0;
    int unsigned wait_cycles = 0;
    lock.get();
    last_accept_cycle = -1;
    vif.awvalid <= 1'b1;
    vif.awaddr  <= addr;
    vif.wvalid  <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= strobe;
    vif.bready  <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (sys.rst_n !== 1'b1) break;
      if (!aw_done && vif.awready === 1'b1) begin
        aw_done = 1;
        vif.awvalid <= 1'b0;
      end
      if (!w_done && vif.wready === 1'b1) begin
        w_done = 1;
        vif.wvalid <= 1'b0;
      end
      if (aw_done && w_done && last_accept_cycle < 0) last_accept_cycle = sys.cycle;
      if (vif.bvalid === 1'b1) break;
      if (++wait_cycles > timeout) $fatal(1, "AXI4-Lite write %04h got no response", addr);
    end

    // A reset loses the access, which then has no response
    if (sys.rst_n !== 1'b1) begin
      idle();
      response_code   = 2'bxx;
      last_resp_cycle = sys.cycle;
      lock.put();
      return;
    end
    if (!aw_done || !w_done) $error("AXI4-Lite write %04h: response before address and data", addr);
    response_code   = vif.bresp;
    last_resp_cycle = sys.cycle;
    if (last_accept_cycle < 0) last_accept_cycle = sys.cycle;
    if (response_code == AXI_OKAY && addr >= REG_SHADOW0 &&
        32'(addr) < 32'(REG_SHADOW0) + 4 * SHADOW_WORDS)
      for (int b = 0; b < 4; b++)
        if (strobe[b]) shadow[4'((addr-REG_SHADOW0)>>2)][8*b+:8] = data[8*b+:8];
    vif.bready <= 1'b0;
    lock.put();
  endtask

  task read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] response_code);
    int unsigned wait_cycles = 0;
    bit ar_done = 0;
    lock.get();
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.rready  <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (sys.rst_n !== 1'b1) break;
      if (!ar_done && vif.arready === 1'b1) begin
        ar_done = 1;
        vif.arvalid <= 1'b0;
      end
      if (vif.rvalid === 1'b1) break;
      if (++wait_cycles > timeout) $fatal(1, "AXI4-Lite read %04h got no response", addr);
    end
    if (sys.rst_n !== 1'b1) begin
      idle();
      data = 'x;
      response_code = 2'bxx;
      lock.put();
      return;
    end
    data = vif.rdata;
    response_code = vif.rresp;
    vif.rready <= 1'b0;
    lock.put();
  endtask
endclass
