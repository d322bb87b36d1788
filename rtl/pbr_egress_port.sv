// =============================================================================
// pbr_egress_port.sv : payload buffer and verdict sync of one port
// =============================================================================

module pbr_egress_port
  import pbr_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = PAYLOAD_BEATS,
    parameter int unsigned LANES        = 2
) (
    input logic clk,
    input logic rst_n,

    // Payload beats from the ingress adapter
    input  logic  payload_valid,
    output logic  payload_ready,
    input  beat_t payload_data,

    // Verdict of the oldest undecided frame
    input logic verdict_hit,
    input logic verdict_approve,

    // Next message offered to the session arbiters, read through a free lane
    output logic                              offer,
    output logic [N_SESSIONS-1:0]             offer_session,
    output logic [     LANES-1:0]             offer_lane,
    output logic [     LANES-1:0][AXIS_W-1:0] lane_data,
    output logic [     LANES-1:0]             lane_last,
    input  logic                              start,
    input  logic [     LANES-1:0]             take
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned FRAME_SLOTS = BUFFER_BEATS / BEATS_SHORT;
  localparam int unsigned BEAT_INDEX_W = $clog2(BUFFER_BEATS);
  localparam int unsigned BEAT_PTR_W = BEAT_INDEX_W + 1;
  localparam int unsigned SLOT_INDEX_W = $clog2(FRAME_SLOTS);
  localparam int unsigned SLOT_PTR_W = SLOT_INDEX_W + 1;
  localparam int unsigned FRAME_POSITION_W = $clog2(BEATS_LONG);

  if (BUFFER_BEATS < BEATS_LONG || (BUFFER_BEATS & (BUFFER_BEATS - 1)) != 0) begin : g_bad_depth
    $error("the payload buffer must be a power of two of at least one long frame");
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // Beats and slot fields sit in flop-array RAMs that are not reset, and the
  // pointers say what is valid. Slot reads are at the dispatch slot (port 0)
  // and at the following or head slot (port 1).
  localparam int unsigned READ_HERE = 0;
  localparam int unsigned READ_OTHER = 1;
  localparam int unsigned SLOT_READS = 2;

  logic [     FRAME_SLOTS-1:0] slot_retired;

  // Frames are kept in arrival order. Slot pointers run tail (next to close),
  // decide (next verdict), dispatch (next to send or drop) and head (oldest
  // not yet retired). Pointers carry a wrap bit and wrap naturally, so both
  // depths must be powers of two.
  logic [      BEAT_PTR_W-1:0] write_ptr;
  logic [      BEAT_PTR_W-1:0] free_ptr;
  logic [      BEAT_PTR_W-1:0] dispatch_addr;
  logic [      SLOT_PTR_W-1:0] tail_ptr;
  logic [      SLOT_PTR_W-1:0] decide_ptr;
  logic [      SLOT_PTR_W-1:0] dispatch_ptr;
  logic [      SLOT_PTR_W-1:0] head_ptr;
  logic                        open;
  logic [FRAME_POSITION_W-1:0] open_position;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  logic                        write_fire;
  logic [FRAME_POSITION_W-1:0] write_position;
  logic [    SLOT_INDEX_W-1:0] tail_slot;
  logic [      BEAT_PTR_W-1:0] beats_used;
  logic [      SLOT_PTR_W-1:0] frames_held;
  logic                        frame_start;
  logic [       SESSION_W-1:0] start_session;

  assign beats_used = write_ptr - free_ptr;
  assign frames_held = tail_ptr - head_ptr;
  assign payload_ready = (beats_used != BEAT_PTR_W'(BUFFER_BEATS)) &
                         (open | (frames_held != SLOT_PTR_W'(FRAME_SLOTS)));
  assign write_fire = payload_valid & payload_ready;
  assign write_position = open ? open_position : '0;
  assign tail_slot = tail_ptr[SLOT_INDEX_W-1:0];
  assign frame_start = write_fire & ~open;
  assign start_session = payload_data.data[B0_SESSION_LSB+:SESSION_W];

  // RAM read ports
  logic [LANES-1:0][BEAT_INDEX_W-1:0] beat_read_addr;
  logic [LANES-1:0][AXIS_W-1:0] beat_read_data;
  logic [SLOT_READS-1:0][SLOT_INDEX_W-1:0] session_read_slot;
  logic [SLOT_READS-1:0][SESSION_W-1:0] session_read;
  logic [SLOT_READS-1:0][SLOT_INDEX_W-1:0] last_read_slot;
  logic [SLOT_READS-1:0][FRAME_POSITION_W-1:0] last_read;
  logic [SLOT_READS-1:0][SLOT_INDEX_W-1:0] approve_read_slot;
  logic [SLOT_READS-1:0] approve_read;

  pbr_ram_flops #(
      .DEPTH     (BUFFER_BEATS),
      .WIDTH     (AXIS_W),
      .READ_PORTS(LANES)
  ) u_beats (
      .clk  (clk),
      .we   (write_fire),
      .waddr(write_ptr[BEAT_INDEX_W-1:0]),
      .wdata(payload_data.data),
      .re   ('1),
      .raddr(beat_read_addr),
      .rdata(beat_read_data)
  );

  pbr_ram_flops #(
      .DEPTH     (FRAME_SLOTS),
      .WIDTH     (SESSION_W),
      .READ_PORTS(SLOT_READS)
  ) u_slot_session (
      .clk  (clk),
      .we   (frame_start),
      .waddr(tail_slot),
      .wdata(start_session),
      .re   ('1),
      .raddr(session_read_slot),
      .rdata(session_read)
  );

  pbr_ram_flops #(
      .DEPTH     (FRAME_SLOTS),
      .WIDTH     (FRAME_POSITION_W),
      .READ_PORTS(SLOT_READS)
  ) u_slot_last (
      .clk  (clk),
      .we   (write_fire & payload_data.last),
      .waddr(tail_slot),
      .wdata(write_position),
      .re   ('1),
      .raddr(last_read_slot),
      .rdata(last_read)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr     <= '0;
      tail_ptr      <= '0;
      open          <= 1'b0;
      open_position <= '0;
    end else if (write_fire) begin
      write_ptr <= write_ptr + 1'b1;
      if (payload_data.last) begin
        tail_ptr <= tail_ptr + 1'b1;
        open     <= 1'b0;
      end else begin
        open          <= 1'b1;
        open_position <= write_position + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict slots
  // ---------------------------------------------------------------------------
  pbr_ram_flops #(
      .DEPTH     (FRAME_SLOTS),
      .WIDTH     (1),
      .READ_PORTS(SLOT_READS)
  ) u_slot_approve (
      .clk  (clk),
      .we   (verdict_hit),
      .waddr(decide_ptr[SLOT_INDEX_W-1:0]),
      .wdata(verdict_approve),
      .re   ('1),
      .raddr(approve_read_slot),
      .rdata(approve_read)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_ptr <= '0;
    end else if (verdict_hit) begin
      decide_ptr <= decide_ptr + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  logic [SLOT_INDEX_W-1:0]                       dispatch_slot;
  logic                                          dispatch_closed;
  logic                                          dispatch_undecided;
  logic                                          dispatch_fresh;
  logic                                          dispatch_approved;
  logic                                          dispatch_rejected;
  logic [  BEAT_PTR_W-1:0]                       next_addr;
  logic                                          drop;
  logic                                          advance;
  logic [  N_SESSIONS-1:0]                       dispatch_session_q;
  logic                                          dispatch_approve_q;

  logic [       LANES-1:0]                       lane_busy;
  logic [       LANES-1:0]                       lane_free;
  logic [       LANES-1:0][    SLOT_INDEX_W-1:0] lane_slot;
  logic [       LANES-1:0][      BEAT_PTR_W-1:0] lane_addr;
  logic [       LANES-1:0][FRAME_POSITION_W-1:0] lane_position;
  logic [       LANES-1:0][FRAME_POSITION_W-1:0] lane_end;

  assign dispatch_slot = dispatch_ptr[SLOT_INDEX_W-1:0];
  assign next_addr = dispatch_addr + BEAT_PTR_W'(last_read[READ_HERE]) + 1'b1;

  // A verdict for an undecided frame is used in the cycle it arrives
  assign dispatch_fresh = verdict_hit & dispatch_undecided;
  assign dispatch_approved = dispatch_undecided ? (dispatch_fresh & verdict_approve) :
                                                  dispatch_approve_q;
  assign dispatch_rejected = dispatch_undecided ? (dispatch_fresh & ~verdict_approve) :
                                                  ~dispatch_approve_q;

  // Lowest free lane serves the offer
  assign lane_free = ~lane_busy & (lane_busy + 1'b1);

  assign offer = dispatch_closed & dispatch_approved & (lane_free != '0);
  assign offer_lane = lane_free;
  assign drop = dispatch_closed & dispatch_rejected;
  assign advance = start | drop;

  assign offer_session = dispatch_session_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch_ptr  <= '0;
      dispatch_addr <= '0;
    end else if (advance) begin
      dispatch_ptr  <= dispatch_ptr + 1'b1;
      dispatch_addr <= next_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch frame fields
  // ---------------------------------------------------------------------------
  // The session and verdict of the dispatch frame are kept in registers,
  // loaded from this slot or the following one with the writes of this cycle
  // bypassed. That keeps the slot multiplexers off the grant path.
  logic [SLOT_INDEX_W-1:0] following_slot;
  logic [SLOT_INDEX_W-1:0] decide_slot;
  logic [   SESSION_W-1:0] session_here;
  logic [   SESSION_W-1:0] session_following;
  logic [  N_SESSIONS-1:0] onehot_here;
  logic [  N_SESSIONS-1:0] onehot_following;
  logic                    approve_here;
  logic                    approve_following;

  assign following_slot = dispatch_slot + 1'b1;
  assign decide_slot = decide_ptr[SLOT_INDEX_W-1:0];

  assign session_read_slot[READ_HERE] = dispatch_slot;
  assign session_read_slot[READ_OTHER] = following_slot;
  assign approve_read_slot[READ_HERE] = dispatch_slot;
  assign approve_read_slot[READ_OTHER] = following_slot;

  assign session_here = (frame_start && tail_slot == dispatch_slot) ? start_session :
                                                                     session_read[READ_HERE];
  assign session_following = (frame_start && tail_slot == following_slot) ? start_session :
                                                                           session_read[READ_OTHER];
  for (genvar s = 0; s < N_SESSIONS; s++) begin : g_session
    assign onehot_here[s]      = (session_here == SESSION_W'(s));
    assign onehot_following[s] = (session_following == SESSION_W'(s));
  end

  assign approve_here = (verdict_hit && decide_slot == dispatch_slot) ? verdict_approve :
                                                                        approve_read[READ_HERE];
  assign approve_following = (verdict_hit && decide_slot == following_slot) ? verdict_approve :
                                                                             approve_read[READ_OTHER];

  // Pointer compares for the dispatch frame, taken one cycle ahead
  logic [SLOT_PTR_W-1:0] decide_next;
  logic [SLOT_PTR_W-1:0] tail_next;
  logic [SLOT_PTR_W-1:0] dispatch_following;

  assign decide_next = decide_ptr + SLOT_PTR_W'(verdict_hit);
  assign tail_next = tail_ptr + SLOT_PTR_W'(write_fire & payload_data.last);
  assign dispatch_following = dispatch_ptr + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch_closed    <= 1'b0;
      dispatch_undecided <= 1'b1;
    end else begin
      dispatch_closed <= advance ? (dispatch_following != tail_next) : (dispatch_ptr != tail_next);
      dispatch_undecided <= advance ? (dispatch_following == decide_next) :
                                      (dispatch_ptr == decide_next);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch_session_q <= '0;
      dispatch_approve_q <= 1'b0;
    end else begin
      dispatch_session_q <= advance ? onehot_following : onehot_here;
      dispatch_approve_q <= advance ? approve_following : approve_here;
    end
  end

  // ---------------------------------------------------------------------------
  // Read lanes
  // ---------------------------------------------------------------------------
  // An idle lane reads the first beat of the frame at the dispatch pointer
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign beat_read_addr[l] = lane_busy[l] ? lane_addr[l][BEAT_INDEX_W-1:0] :
                                              dispatch_addr[BEAT_INDEX_W-1:0];
    assign lane_data[l] = beat_read_data[l];
    assign lane_last[l] = lane_busy[l] ? (lane_position[l] == lane_end[l]) :
                                         (last_read[READ_HERE] == '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lane_busy[l] <= 1'b0;
        lane_slot[l] <= '0;
        lane_addr[l] <= '0;
        lane_position[l] <= '0;
        lane_end[l] <= '0;
      end else if (take[l]) begin
        if (!lane_busy[l]) begin
          lane_busy[l] <= ~lane_last[l];
          lane_slot[l] <= dispatch_slot;
          lane_addr[l] <= dispatch_addr + 1'b1;
          lane_position[l] <= FRAME_POSITION_W'(1);
          lane_end[l] <= last_read[READ_HERE];
        end else begin
          lane_busy[l] <= ~lane_last[l];
          lane_addr[l] <= lane_addr[l] + 1'b1;
          lane_position[l] <= lane_position[l] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement
  // ---------------------------------------------------------------------------
  // Lanes can finish out of order, so each frame is flagged when it is done
  // and the head walks over flagged frames one per cycle to free the space
  logic head_retire;

  assign last_read_slot[READ_HERE] = dispatch_slot;
  assign last_read_slot[READ_OTHER] = head_ptr[SLOT_INDEX_W-1:0];

  assign head_retire = (head_ptr != dispatch_ptr) & slot_retired[head_ptr[SLOT_INDEX_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_retired <= '0;
    end else begin
      if (frame_start) begin
        slot_retired[tail_slot] <= 1'b0;
      end
      if (drop) begin
        slot_retired[dispatch_slot] <= 1'b1;
      end
      for (int l = 0; l < LANES; l++) begin
        if (take[l] && lane_last[l]) begin
          slot_retired[lane_busy[l]?lane_slot[l] : dispatch_slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ptr <= '0;
      free_ptr <= '0;
    end else if (head_retire) begin
      head_ptr <= head_ptr + 1'b1;
      free_ptr <= free_ptr + BEAT_PTR_W'(last_read[READ_OTHER]) + 1'b1;
    end
  end

endmodule
