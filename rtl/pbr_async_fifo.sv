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

  typedef enum logic {
    READ_FLUSH,
    READ_RUN
  } read_state_e;

  function automatic logic [PTR_W-1:0] to_gray(logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // Phases count 00, 01, 11, 10 in gray code. The odd ones (01 and 10) ask
  // the read side to flush, the even ones let both sides run.
  function automatic logic [1:0] next_phase(logic [1:0] phase);
    return {phase[0], ~phase[1]};
  endfunction

  function automatic logic flushing(logic [1:0] phase);
    return phase[1] ^ phase[0];
  endfunction

  // ---------------------------------------------------------------------------
  // Crossing signals
  // ---------------------------------------------------------------------------
  // Every signal that crosses is a flop output and moves one bit at a time.
  // The write side steps write_phase, and the read side copies a flushing
  // phase into read_phase once it has flushed, and a running phase once it
  // sees the write pointer at zero. A phase moves on only after the other
  // side has copied it, so a late sample shows an older phase, which is never
  // taken for the current one. A read-side reset asks for a flush with
  // read_need.
  logic [      1:0] write_phase;
  logic [PTR_W-1:0] write_gray;
  logic             write_in_reset;
  logic [      1:0] read_phase;
  logic             read_need;
  logic [PTR_W-1:0] read_gray;

  logic [      1:0] write_sees_phase;
  logic             write_sees_need;
  logic [PTR_W-1:0] write_sees_read_gray;
  logic [      1:0] read_sees_phase;
  logic [PTR_W-1:0] read_sees_write_gray;
  logic             read_sees_write_reset;

  always_ff @(posedge wr_clk) write_in_reset <= !wr_rst_n;

  pbr_sync #(
      .WIDTH(PTR_W + 3)
  ) u_write_sync (
      .clk     (wr_clk),
      .rst_n   (wr_rst_n),
      .async_in({read_gray, read_phase, read_need}),
      .sync_out({write_sees_read_gray, write_sees_phase, write_sees_need})
  );

  pbr_sync #(
      .WIDTH(PTR_W + 3)
  ) u_read_sync (
      .clk     (rd_clk),
      .rst_n   (rd_rst_n),
      .async_in({write_gray, write_phase, write_in_reset}),
      .sync_out({read_sees_write_gray, read_sees_phase, read_sees_write_reset})
  );

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  logic [PTR_W-1:0] write_bin;
  logic             flushed;
  logic             full;
  logic             push;

  assign flushed = flushing(write_phase) && write_sees_phase == write_phase;
  assign wr_running = !flushing(write_phase) && write_sees_phase == write_phase;
  assign full = write_gray == {~write_sees_read_gray[PTR_W-1-:2], write_sees_read_gray[PTR_W-3:0]};
  assign in_ready = wr_rst_n && wr_running && !write_sees_need && !full;
  assign push = in_valid && in_ready;

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      write_bin <= '0;
    end else if (!flushing(write_phase) && write_sees_need) begin
      write_bin <= '0;
    end else if (push) begin
      write_bin <= write_bin + 1'b1;
    end
  end

  // A write-side reset does not clear the phase or the pointer that the read
  // side sees, because the jump would reach a running read side as a
  // multi-bit change, and a phase moved back could match a phase that the
  // read side copied long ago. A reset steps the phase to the next flush,
  // and the pointer is cleared once the read side has flushed. Any starting
  // phase works.
  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      if (!flushing(write_phase)) write_phase <= next_phase(write_phase);
    end else if (flushed || (!flushing(write_phase) && write_sees_need)) begin
      write_phase <= next_phase(write_phase);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_rst_n && flushed) begin
      write_gray <= '0;
    end else if (push) begin
      write_gray <= to_gray(write_bin + 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  read_state_e             read_state;
  logic        [PTR_W-1:0] read_bin;
  logic                    empty;
  logic                    pop;
  logic        [      1:0] read_settle;
  logic                    read_settled;
  logic                    resume;
  logic        [      1:0] running_phase;

  assign empty = read_gray == read_sees_write_gray;
  assign rd_running = read_state == READ_RUN;
  assign out_valid = rd_rst_n && rd_running && !empty;
  assign pop = out_valid && out_ready;

  // The synchronizer shows zeros for two cycles after a read-side reset,
  // which could pass for a running phase and a cleared pointer, and a
  // write side in reset may still move its phase and pointer, so the read
  // side waits until both have settled before it follows the phase
  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n || read_sees_write_reset) begin
      read_settle <= '0;
    end else if (!read_settled) begin
      read_settle <= read_settle + 1'b1;
    end
  end

  assign read_settled = read_settle == '1;
  assign running_phase = next_phase(read_phase);
  assign resume = read_settled && read_sees_phase == running_phase && read_sees_write_gray == '0;

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      read_state <= READ_FLUSH;
      read_need  <= 1'b1;
      read_bin   <= '0;
      read_gray  <= '0;
    end else if (read_state == READ_FLUSH) begin
      if (read_settled && flushing(read_sees_phase)) begin
        read_need <= 1'b0;
      end else if (resume) begin
        read_state <= READ_RUN;
      end
    end else if (read_sees_phase != read_phase) begin
      read_state <= READ_FLUSH;
      read_bin   <= '0;
      read_gray  <= '0;
    end else if (pop) begin
      read_bin  <= read_bin + 1'b1;
      read_gray <= to_gray(read_bin + 1'b1);
    end
  end

  // The copied phase holds through a read-side reset for the same reasons
  always_ff @(posedge rd_clk) begin
    if (rd_rst_n && read_state == READ_FLUSH && (read_settled && flushing(
            read_sees_phase
        ) || resume)) begin
      read_phase <= read_sees_phase;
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
