// =============================================================================
// pbr_async_fifo.sv : two-clock FIFO with gray-coded pointers
// =============================================================================

module pbr_async_fifo #(
    parameter type         T     = logic,
    parameter int unsigned DEPTH = 8
) (
    input  logic wr_clk,
    input  logic wr_rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic wr_running,
    output logic wr_peer_reset,

    input  logic rd_clk,
    input  logic rd_rst_n,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data,
    output logic rd_running
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;

  if (DEPTH < 4 || (1 << ADDR_W) != DEPTH) begin : g_depth_check
    $error("async FIFO depth must be a power of two of at least 4");
  end

  // Handshake phases in gray order. A reset starts a side at PHASE_RESET, and
  // the reset value of every crossing copy is PHASE_DONE, which no side waits
  // for until its last step.
  typedef enum logic [1:0] {
    PHASE_RESET = 2'b01,
    PHASE_ASK   = 2'b11,
    PHASE_CLEAR = 2'b10,
    PHASE_DONE  = 2'b00
  } phase_e;

  function automatic phase_e next_phase(phase_e phase);
    case (phase)
      PHASE_RESET: return PHASE_ASK;
      PHASE_ASK:   return PHASE_CLEAR;
      default:     return PHASE_DONE;
    endcase
  endfunction

  function automatic logic [PTR_W-1:0] to_gray(logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Crossing signals
  // ---------------------------------------------------------------------------
  // Each side echoes the phase that it sees of the other side, and steps its
  // own phase only when the echo shows that phase. A side holds its pointer
  // at zero until both phases are done and the other side echoes done.
  //
  // After a reset the echo path can still hold three older values (the echo
  // register and the two synchronizer stages on the far side). Four phases
  // must each be echoed in order, so at least the last echo was sampled
  // after the reset, and the far side has seen this side not done, and
  // cleared, since the reset.
  //
  // A running pointer jumps to zero only on its own side's reset, at the
  // edge that sets PHASE_RESET. It passes one more register than the phase,
  // so that a bit that settles a cycle late never shows the jump first.
  phase_e             write_phase;
  phase_e             write_echo;
  logic   [PTR_W-1:0] write_gray;
  phase_e             read_phase;
  phase_e             read_echo;
  logic   [PTR_W-1:0] read_gray;

  phase_e             write_sees_phase;
  phase_e             write_sees_echo;
  logic   [PTR_W-1:0] write_sync_gray;
  logic   [PTR_W-1:0] write_sees_read_gray;
  phase_e             read_sees_phase;
  phase_e             read_sees_echo;
  logic   [PTR_W-1:0] read_sync_gray;
  logic   [PTR_W-1:0] read_sees_write_gray;

  pbr_sync #(
      .WIDTH(PTR_W + 4)
  ) u_write_sync (
      .clk     (wr_clk),
      .rst_n   (wr_rst_n),
      .async_in({read_gray, read_phase, read_echo}),
      .sync_out({write_sync_gray, write_sees_phase, write_sees_echo})
  );

  pbr_sync #(
      .WIDTH(PTR_W + 4)
  ) u_read_sync (
      .clk     (rd_clk),
      .rst_n   (rd_rst_n),
      .async_in({write_gray, write_phase, write_echo}),
      .sync_out({read_sync_gray, read_sees_phase, read_sees_echo})
  );

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      write_sees_read_gray <= '0;
    end else begin
      write_sees_read_gray <= write_sync_gray;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      read_sees_write_gray <= '0;
    end else begin
      read_sees_write_gray <= read_sync_gray;
    end
  end

  // ---------------------------------------------------------------------------
  // Write side handshake
  // ---------------------------------------------------------------------------
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      write_phase <= PHASE_RESET;
      write_echo  <= PHASE_DONE;
    end else begin
      write_echo <= write_sees_phase;
      if (write_phase != PHASE_DONE && write_sees_echo == write_phase) begin
        write_phase <= next_phase(write_phase);
      end
    end
  end

  assign wr_running = wr_rst_n && write_phase == PHASE_DONE && write_sees_echo == PHASE_DONE &&
                      write_sees_phase == PHASE_DONE;
  assign wr_peer_reset = wr_rst_n && write_sees_phase != PHASE_DONE;

  // ---------------------------------------------------------------------------
  // Write pointer
  // ---------------------------------------------------------------------------
  logic [PTR_W-1:0] write_bin;
  logic             full;
  logic             push;

  assign full = write_gray == {~write_sees_read_gray[PTR_W-1-:2], write_sees_read_gray[PTR_W-3:0]};
  assign in_ready = wr_running && !full;
  assign push = in_valid && in_ready;

  always_ff @(posedge wr_clk) begin
    if (!wr_running) begin
      write_bin  <= '0;
      write_gray <= '0;
    end else if (push) begin
      write_bin  <= write_bin + 1'b1;
      write_gray <= to_gray(write_bin + 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Read side handshake
  // ---------------------------------------------------------------------------
  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      read_phase <= PHASE_RESET;
      read_echo  <= PHASE_DONE;
    end else begin
      read_echo <= read_sees_phase;
      if (read_phase != PHASE_DONE && read_sees_echo == read_phase) begin
        read_phase <= next_phase(read_phase);
      end
    end
  end

  assign rd_running = rd_rst_n && read_phase == PHASE_DONE && read_sees_echo == PHASE_DONE &&
                      read_sees_phase == PHASE_DONE;

  // ---------------------------------------------------------------------------
  // Read pointer
  // ---------------------------------------------------------------------------
  logic [PTR_W-1:0] read_bin;
  logic             empty;
  logic             pop;

  assign empty = read_gray == read_sees_write_gray;
  assign out_valid = rd_running && !empty;
  assign pop = out_valid && out_ready;

  always_ff @(posedge rd_clk) begin
    if (!rd_running) begin
      read_bin  <= '0;
      read_gray <= '0;
    end else if (pop) begin
      read_bin  <= read_bin + 1'b1;
      read_gray <= to_gray(read_bin + 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  pbr_ram_flops #(
      .DEPTH          (DEPTH),
      .WIDTH          ($bits(T)),
      .READ_PORTS     (1),
      .READ_REGISTERED(1'b0),
      .ADDR_W         (ADDR_W)
  ) u_storage (
      .clk  (wr_clk),
      .we   (push),
      .waddr(write_bin[ADDR_W-1:0]),
      .wdata(in_data),
      .re   (out_valid),
      .raddr(read_bin[ADDR_W-1:0]),
      .rdata(out_data)
  );

endmodule
