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

  typedef enum logic [1:0] {
    WRITE_DRAIN,
    WRITE_REQUEST,
    WRITE_RELEASE,
    WRITE_RUN
  } write_state_e;

  typedef enum logic [1:0] {
    READ_NEED,
    READ_ACK,
    READ_RUN
  } read_state_e;

  function automatic logic [PTR_W-1:0] to_gray(logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Crossing signals
  // ---------------------------------------------------------------------------
  // Every signal that crosses is a flop output. The write side leads the
  // flush handshake: it raises write_request once it sees read_ack low, the
  // read side flushes and raises read_ack, and both run again once the
  // request and the acknowledge are low and both pointers are seen at zero.
  // A read-side reset asks for the handshake with read_need.
  logic             write_request;
  logic [PTR_W-1:0] write_gray;
  logic             read_ack;
  logic             read_need;
  logic [PTR_W-1:0] read_gray;

  logic             write_sees_ack;
  logic             write_sees_need;
  logic [PTR_W-1:0] write_sees_read_gray;
  logic             read_sees_request;
  logic [PTR_W-1:0] read_sees_write_gray;

  pbr_sync #(
      .WIDTH(PTR_W + 2)
  ) u_write_sync (
      .clk     (wr_clk),
      .rst_n   (wr_rst_n),
      .async_in({read_gray, read_ack, read_need}),
      .sync_out({write_sees_read_gray, write_sees_ack, write_sees_need})
  );

  pbr_sync #(
      .WIDTH(PTR_W + 1)
  ) u_read_sync (
      .clk     (rd_clk),
      .rst_n   (rd_rst_n),
      .async_in({write_gray, write_request}),
      .sync_out({read_sees_write_gray, read_sees_request})
  );

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  write_state_e             write_state;
  logic         [PTR_W-1:0] write_bin;
  logic                     full;
  logic                     push;

  assign full = write_gray == {~write_sees_read_gray[PTR_W-1-:2], write_sees_read_gray[PTR_W-3:0]};
  assign in_ready = wr_rst_n && (write_state == WRITE_RUN) && !write_sees_need && !full;
  assign push = in_valid && in_ready;
  assign wr_running = write_state == WRITE_RUN;

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      write_state   <= WRITE_DRAIN;
      write_request <= 1'b0;
      write_bin     <= '0;
    end else begin
      case (write_state)
        WRITE_DRAIN: begin
          if (!write_sees_ack) begin
            write_state   <= WRITE_REQUEST;
            write_request <= 1'b1;
          end
        end
        WRITE_REQUEST: begin
          if (write_sees_ack) begin
            write_state   <= WRITE_RELEASE;
            write_request <= 1'b0;
          end
        end
        WRITE_RELEASE: begin
          if (!write_sees_ack && write_sees_read_gray == '0) begin
            write_state <= WRITE_RUN;
          end
        end
        WRITE_RUN: begin
          if (write_sees_need) begin
            write_state <= WRITE_DRAIN;
            write_bin   <= '0;
          end else if (push) begin
            write_bin <= write_bin + 1'b1;
          end
        end
        default: write_state <= WRITE_DRAIN;
      endcase
    end
  end

  // The pointer that the read side sees holds through a write-side reset and
  // is cleared only while the read side acknowledges a flush, because a jump
  // while the read side runs would show it words that were never written.
  // The read side leaves its flush only once it sees the cleared pointer.
  always_ff @(posedge wr_clk) begin
    if (wr_rst_n && write_state != WRITE_RUN && write_state != WRITE_RELEASE && write_sees_ack) begin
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

  assign empty = read_gray == read_sees_write_gray;
  assign out_valid = rd_rst_n && (read_state == READ_RUN) && !empty;
  assign pop = out_valid && out_ready;
  assign rd_running = read_state == READ_RUN;

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      read_state <= READ_NEED;
      read_need  <= 1'b1;
      read_ack   <= 1'b0;
      read_bin   <= '0;
      read_gray  <= '0;
    end else begin
      case (read_state)
        READ_NEED: begin
          if (read_sees_request) begin
            read_state <= READ_ACK;
            read_need  <= 1'b0;
            read_ack   <= 1'b1;
          end
        end
        READ_ACK: begin
          if (!read_sees_request && read_sees_write_gray == '0) begin
            read_state <= READ_RUN;
            read_ack   <= 1'b0;
          end
        end
        READ_RUN: begin
          if (read_sees_request) begin
            read_state <= READ_ACK;
            read_ack   <= 1'b1;
            read_bin   <= '0;
            read_gray  <= '0;
          end else if (pop) begin
            read_bin  <= read_bin + 1'b1;
            read_gray <= to_gray(read_bin + 1'b1);
          end
        end
        default: read_state <= READ_NEED;
      endcase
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
