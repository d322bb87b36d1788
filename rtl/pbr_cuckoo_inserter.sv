// =============================================================================
// pbr_cuckoo_inserter.sv : background symbol insert, delete and displacement
// =============================================================================

module pbr_cuckoo_inserter
  import pbr_pkg::*;
  import pbr_symbol_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Commands from control
    input  logic        cmd_valid,
    output logic        cmd_ready,
    input  sym_cmd_t    cmd_data,
    output sym_status_e status,

    // Index clear by control before an insert writes
    output logic                 clear_valid,
    output logic [SYM_IDX_W-1:0] clear_index,
    input  logic                 clear_done,

    // Init sweep
    input logic               sweep,
    input logic [SWEEP_W-1:0] sweep_addr,

    // Way write ports, shared address and data
    output logic       [          1:0] way_we,
    output logic       [SYM_WAY_W-1:0] way_waddr,
    output sym_entry_t                 way_wdata,

    // Stash
    output logic       [           KEY_W-1:0] stash_find_key,
    input  logic                              stash_find_hit,
    input  logic       [STASH_POSITION_W-1:0] stash_find_position,
    output logic       [STASH_POSITION_W-1:0] stash_read_position,
    input  sym_entry_t                        stash_read_entry,
    input  logic       [     STASH_DEPTH-1:0] stash_occupied,
    output logic                              stash_we,
    output logic       [STASH_POSITION_W-1:0] stash_write_position,
    output sym_entry_t                        stash_wdata
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_FIND_OWNER,
    ST_FIND_DIRECTORY0,
    ST_FIND_DIRECTORY1,
    ST_MATCH,
    ST_ACT,
    ST_CLEAR,
    ST_WALK_START,
    ST_WALK_OWNER,
    ST_WALK_DIRECTORY,
    ST_WALK_CHECK,
    ST_WALK_FAIL,
    ST_MOVE_READ,
    ST_MOVE_WRITE,
    ST_HEAD,
    ST_STASH_PUT,
    ST_STASH_CLEAR,
    ST_REHOME_NEXT
  } state_e;

  typedef enum logic [1:0] {
    JOB_INSERT,
    JOB_DELETE,
    JOB_SET_CLASS,
    JOB_REHOME
  } job_e;

  localparam int unsigned REHOME_W = STASH_POSITION_W + 1;

  state_e                                state;
  logic                                  swept;
  job_e                                  job;
  sym_status_e                           status_q;

  // Key being placed, deleted or reclassed
  logic           [           KEY_W-1:0] job_key;
  logic           [       SYM_IDX_W-1:0] job_idx;
  logic           [         CLASS_W-1:0] job_tick;
  logic           [         CLASS_W-1:0] job_lot;
  logic           [       SYM_WAY_W-1:0] job_slot              [       2];
  logic                                  job_bad_index;

  // Find results
  logic           [                 1:0] occupant_valid;
  logic           [       SYM_IDX_W-1:0] occupant_idx          [       2];
  logic                                  idx_used;
  logic           [                 1:0] match;
  logic                                  stash_hit;
  logic           [STASH_POSITION_W-1:0] stash_position;

  // Displacement path: victim[i] sits in path slot i and moves to slot i + 1
  logic           [        PATH_LEN-1:0] path_way;
  logic           [       SYM_WAY_W-1:0] path_slot             [PATH_LEN];
  logic                                  victim_we;
  logic           [                 1:0] victim_re;
  logic           [       SYM_IDX_W-1:0] victim_at_depth;
  logic           [       SYM_IDX_W-1:0] victim_before_depth;
  logic           [          KICK_W-1:0] depth;
  logic                                  walk_way;
  logic                                  next_way;
  logic           [       SYM_WAY_W-1:0] next_slot;
  logic           [        REHOME_W-1:0] rehome_position;

  // Directory RAM ports
  logic           [                 1:0] owner_re;
  logic           [       SYM_WAY_W-1:0] owner_raddr           [       2];
  sym_owner_t                            owner_rdata           [       2];
  logic           [                 1:0] owner_we;
  logic           [       SYM_WAY_W-1:0] owner_waddr;
  sym_owner_t                            owner_wdata;

  logic                                  directory_re;
  logic           [       SYM_IDX_W-1:0] directory_raddr;
  sym_directory_t                        directory_rdata;
  logic                                  directory_we;
  logic           [       SYM_IDX_W-1:0] directory_waddr;
  sym_directory_t                        directory_wdata;

  // Decode helpers
  logic                                  sweep_hit;
  logic                                  cmd_fire;
  logic                                  key_present;
  logic           [STASH_POSITION_W-1:0] stash_free_position;
  logic                                  stash_full;
  logic                                  revisit;
  sym_owner_t                            walk_owner;
  logic           [STASH_POSITION_W-1:0] rehome_found_position;
  logic                                  rehome_found;
  logic           [       SYM_WAY_W-1:0] move_slot;
  logic                                  move_way;
  logic           [          KICK_W-1:0] move_step;
  logic           [          KICK_W-1:0] previous_step;

  if (N_SYMBOLS >= SWEEP_DEPTH) begin : g_sweep_full
    assign sweep_hit = sweep;
  end else begin : g_sweep_part
    assign sweep_hit = sweep && (32'(sweep_addr) < N_SYMBOLS);
  end
  assign cmd_ready = (state == ST_IDLE) && swept && !sweep;
  assign cmd_fire = cmd_valid && cmd_ready;
  assign status = status_q;

  assign clear_valid = (state == ST_CLEAR);
  assign clear_index = job_idx;

  assign key_present = idx_used | (|match) | stash_hit;
  assign stash_full = &stash_occupied;
  assign walk_owner = owner_rdata[path_way[depth]];
  assign move_step = depth + 1'b1;
  assign move_way = path_way[move_step];
  assign move_slot = path_slot[move_step];
  assign previous_step = depth - 1'b1;

  // Victims of the path, written as the walk reaches each slot
  assign victim_we = (state == ST_WALK_OWNER);
  assign victim_re = {
    (state == ST_MOVE_WRITE) && (depth != '0), (state == ST_MOVE_READ) || (state == ST_MOVE_WRITE)
  };

  pbr_ram_flops #(
      .DEPTH          (PATH_LEN),
      .WIDTH          (SYM_IDX_W),
      .READ_PORTS     (2),
      .READ_REGISTERED(1'b0),
      .ADDR_W         (KICK_W)
  ) u_victims (
      .clk  (clk),
      .we   (victim_we),
      .waddr(depth),
      .wdata(walk_owner.sym_idx),
      .re   (victim_re),
      .raddr({previous_step, depth}),
      .rdata({victim_before_depth, victim_at_depth})
  );

  // ---------------------------------------------------------------------------
  // Directory tables
  // ---------------------------------------------------------------------------
  // Four owners share one word (two where an owner is wider than 16 bits),
  // and a write changes its own owner through the write mask. The sweep still
  // clears one owner a cycle.
  localparam int unsigned OWNER_W = $bits(sym_owner_t);
  localparam int unsigned OWNER_LANES = (OWNER_W <= 16) ? 4 : 2;
  localparam int unsigned OWNER_LANE_W = $clog2(OWNER_LANES);
  localparam int unsigned OWNER_WORDS = (N_SYMBOLS + OWNER_LANES - 1) / OWNER_LANES;
  localparam int unsigned OWNER_WORD_W = OWNER_LANES * OWNER_W;
  localparam int unsigned OWNER_ADDR_W = idx_w(OWNER_WORDS);

  logic [OWNER_WORD_W-1:0] owner_word_wmask;

  always_comb begin
    for (int lane = 0; lane < OWNER_LANES; lane++) begin
      owner_word_wmask[lane*OWNER_W+:OWNER_W] =
          {OWNER_W{owner_waddr[OWNER_LANE_W-1:0] == OWNER_LANE_W'(lane)}};
    end
  end

  for (genvar w = 0; w < 2; w++) begin : g_owner
    logic [   SYM_WAY_W-1:0] write_address;
    logic [OWNER_WORD_W-1:0] word_rdata;
    logic [OWNER_LANE_W-1:0] lane_q;

    // Each way takes its write address through its own enable gate. Synthesis
    // left one shared gate driving the address pins of both ways' 64 macros
    // unbuffered, which missed the clock by 458 ps.
    assign write_address = owner_waddr & {SYM_WAY_W{owner_we[w]}};

    pbr_ram_1r1w #(
        .DEPTH (OWNER_WORDS),
        .MASKED(1'b1),
        .WIDTH (OWNER_WORD_W)
    ) u_owner (
        .clk  (clk),
        .we   (owner_we[w]),
        .waddr(OWNER_ADDR_W'(write_address >> OWNER_LANE_W)),
        .wdata({OWNER_LANES{owner_wdata}}),
        .wmask(owner_word_wmask),
        .re   (owner_re[w]),
        .raddr(OWNER_ADDR_W'(owner_raddr[w] >> OWNER_LANE_W)),
        .rdata(word_rdata)
    );

    always_ff @(posedge clk) begin
      if (owner_re[w]) lane_q <= owner_raddr[w][OWNER_LANE_W-1:0];
    end

    assign owner_rdata[w] = word_rdata[lane_q*OWNER_W+:OWNER_W];
  end

  pbr_ram_1r1w #(
      .DEPTH(N_SYMBOLS),
      .WIDTH($bits(sym_directory_t))
  ) u_directory (
      .clk  (clk),
      .we   (directory_we),
      .waddr(directory_waddr),
      .wdata(directory_wdata),
      .re   (directory_re),
      .raddr(directory_raddr),
      .rdata(directory_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stash helpers
  // ---------------------------------------------------------------------------
  always_comb begin
    stash_free_position = '0;
    for (int e = STASH_DEPTH - 1; e >= 0; e--) begin
      if (!stash_occupied[e]) stash_free_position = STASH_POSITION_W'(e);
    end
  end

  always_comb begin
    rehome_found          = 1'b0;
    rehome_found_position = '0;
    for (int e = STASH_DEPTH - 1; e >= 0; e--) begin
      if (stash_occupied[e] && (REHOME_W'(e) >= rehome_position)) begin
        rehome_found          = 1'b1;
        rehome_found_position = STASH_POSITION_W'(e);
      end
    end
  end

  assign stash_find_key = job_key;
  assign stash_read_position = (state == ST_REHOME_NEXT) ? rehome_found_position : stash_position;

  // ---------------------------------------------------------------------------
  // Path revisit check
  // ---------------------------------------------------------------------------
  // Each step of a walk depends only on the slot it stands on, so a walk
  // that returns to a slot of its own path can never reach a free one. It is
  // dropped at once and the walk from the other way is tried.
  always_comb begin
    revisit = 1'b0;
    for (int i = 0; i < PATH_LEN; i++) begin
      if ((KICK_W'(i) <= depth) && (path_way[i] == next_way) && (path_slot[i] == next_slot)) begin
        revisit = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table reads and writes
  // ---------------------------------------------------------------------------
  always_comb begin
    owner_re             = '0;
    owner_raddr[0]       = job_slot[0];
    owner_raddr[1]       = job_slot[1];
    directory_re         = 1'b0;
    directory_raddr      = job_idx;

    owner_we             = '0;
    owner_waddr          = path_slot[0];
    owner_wdata          = '0;
    way_we               = '0;
    way_waddr            = path_slot[0];
    way_wdata            = '0;
    directory_we         = 1'b0;
    directory_waddr      = job_idx;
    directory_wdata      = '0;
    stash_we             = 1'b0;
    stash_write_position = stash_position;
    stash_wdata          = '0;

    case (state)
      ST_FIND_OWNER: begin
        owner_re = 2'b11;
        directory_re = 1'b1;
      end

      ST_FIND_DIRECTORY0: begin
        directory_re    = 1'b1;
        directory_raddr = owner_rdata[0].sym_idx;
      end

      ST_FIND_DIRECTORY1: begin
        directory_re    = 1'b1;
        directory_raddr = occupant_idx[1];
      end

      ST_ACT: begin
        if (job == JOB_DELETE) begin
          way_waddr = match[0] ? job_slot[0] : job_slot[1];
          owner_waddr = way_waddr;
          directory_waddr = match[0] ? occupant_idx[0] : occupant_idx[1];
          if (match[0] || match[1]) begin
            way_we[0] = match[0];
            way_we[1] = !match[0];
            owner_we    = way_we;
            directory_we    = 1'b1;
          end else if (stash_hit) begin
            stash_we  = 1'b1;
            directory_we    = 1'b1;
            directory_waddr = stash_read_entry.sym_idx;
          end
        end else if (job == JOB_SET_CLASS) begin
          way_waddr                  = match[0] ? job_slot[0] : job_slot[1];
          way_wdata.valid            = 1'b1;
          way_wdata.key              = job_key;
          way_wdata.sym_idx          = match[0] ? occupant_idx[0] : occupant_idx[1];
          way_wdata.tick_class       = job_tick;
          way_wdata.lot_class        = job_lot;
          directory_waddr            = way_wdata.sym_idx;
          directory_wdata.valid      = 1'b1;
          directory_wdata.key        = job_key;
          directory_wdata.tick_class = job_tick;
          directory_wdata.lot_class  = job_lot;
          if (match[0] || match[1]) begin
            way_we[0] = match[0];
            way_we[1] = !match[0];
            directory_we    = 1'b1;
          end else if (stash_hit) begin
            stash_we               = 1'b1;
            stash_wdata            = stash_read_entry;
            stash_wdata.tick_class = job_tick;
            stash_wdata.lot_class  = job_lot;
            directory_waddr        = stash_read_entry.sym_idx;
            directory_we           = 1'b1;
          end
        end
      end

      ST_WALK_START: begin
        owner_re[walk_way] = 1'b1;
      end

      ST_WALK_OWNER: begin
        directory_re    = 1'b1;
        directory_raddr = walk_owner.sym_idx;
      end

      ST_WALK_CHECK: begin
        owner_re[next_way]    = !revisit;
        owner_raddr[next_way] = next_slot;
      end

      // Victims are written from the free end back toward the new key, one
      // slot per cycle, so every key is in its new slot before its old slot is
      // overwritten and a lookup always finds it in one of them.
      ST_MOVE_READ: begin
        directory_re    = 1'b1;
        directory_raddr = victim_at_depth;
      end

      ST_MOVE_WRITE: begin
        way_we[move_way]     = 1'b1;
        way_waddr            = move_slot;
        way_wdata.valid      = 1'b1;
        way_wdata.key        = directory_rdata.key;
        way_wdata.sym_idx    = victim_at_depth;
        way_wdata.tick_class = directory_rdata.tick_class;
        way_wdata.lot_class  = directory_rdata.lot_class;
        owner_we[move_way]   = 1'b1;
        owner_waddr          = move_slot;
        owner_wdata.valid    = 1'b1;
        owner_wdata.sym_idx  = victim_at_depth;
        directory_re         = (depth != '0);
        directory_raddr      = victim_before_depth;
      end

      ST_HEAD: begin
        way_we[path_way[0]]        = 1'b1;
        way_wdata.valid            = 1'b1;
        way_wdata.key              = job_key;
        way_wdata.sym_idx          = job_idx;
        way_wdata.tick_class       = job_tick;
        way_wdata.lot_class        = job_lot;
        owner_we[path_way[0]]      = 1'b1;
        owner_wdata.valid          = 1'b1;
        owner_wdata.sym_idx        = job_idx;
        directory_we               = (job == JOB_INSERT);
        directory_wdata.valid      = 1'b1;
        directory_wdata.key        = job_key;
        directory_wdata.tick_class = job_tick;
        directory_wdata.lot_class  = job_lot;
      end

      ST_STASH_PUT: begin
        stash_we                   = 1'b1;
        stash_write_position       = stash_free_position;
        stash_wdata.valid          = 1'b1;
        stash_wdata.key            = job_key;
        stash_wdata.sym_idx        = job_idx;
        stash_wdata.tick_class     = job_tick;
        stash_wdata.lot_class      = job_lot;
        directory_we               = 1'b1;
        directory_wdata.valid      = 1'b1;
        directory_wdata.key        = job_key;
        directory_wdata.tick_class = job_tick;
        directory_wdata.lot_class  = job_lot;
      end

      // A lookup that read the ways in the cycle of the head write compares the
      // stash a cycle later, so the entry is cleared one cycle after that write.
      ST_STASH_CLEAR: begin
        stash_we = 1'b1;
        stash_write_position = rehome_position[STASH_POSITION_W-1:0];
      end

      default: ;
    endcase

    // Init sweep clears both ways and the directory
    if (sweep) begin
      way_we    = {2{sweep_hit}};
      way_waddr = sweep_addr[SYM_WAY_W-1:0];
      way_wdata = '0;
      owner_we    = {2{sweep_hit}};
      owner_waddr = sweep_addr[SYM_WAY_W-1:0];
      owner_wdata = '0;
      directory_we    = sweep_hit;
      directory_waddr = sweep_addr[SYM_IDX_W-1:0];
      directory_wdata = '0;
      stash_we  = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state           <= ST_IDLE;
      job             <= JOB_INSERT;
      status_q        <= SYM_ST_IDLE;
      depth           <= '0;
      walk_way        <= 1'b0;
      rehome_position <= '0;
      swept           <= 1'b0;
    end else if (sweep) begin
      state    <= ST_IDLE;
      status_q <= SYM_ST_IDLE;
      swept    <= 1'b1;
    end else begin
      case (state)
        ST_IDLE: begin
          if (cmd_fire) begin
            status_q <= SYM_ST_BUSY;
            state    <= ST_FIND_OWNER;
            case (cmd_data.cmd)
              SYM_CMD_INSERT:    job <= JOB_INSERT;
              SYM_CMD_DELETE:    job <= JOB_DELETE;
              SYM_CMD_SET_CLASS: job <= JOB_SET_CLASS;
              default: begin
                status_q <= SYM_ST_NOT_FOUND;
                state    <= ST_IDLE;
              end
            endcase
          end
        end

        ST_FIND_OWNER:      state <= ST_FIND_DIRECTORY0;
        ST_FIND_DIRECTORY0: state <= ST_FIND_DIRECTORY1;
        ST_FIND_DIRECTORY1: state <= ST_MATCH;
        ST_MATCH:           state <= ST_ACT;

        ST_ACT: begin
          walk_way <= 1'b0;
          case (job)
            JOB_INSERT, JOB_REHOME: begin
              if (job == JOB_INSERT && job_bad_index) begin
                status_q <= SYM_ST_BAD_INDEX;
                state    <= ST_IDLE;
              end else if (job == JOB_INSERT && key_present) begin
                status_q <= SYM_ST_DUPLICATE;
                state    <= ST_IDLE;
              end else if (job == JOB_INSERT) begin
                state <= ST_CLEAR;
              end else if (!occupant_valid[0] || !occupant_valid[1]) begin
                state <= ST_HEAD;
              end else begin
                state <= ST_WALK_START;
              end
            end

            // A delete that frees a way slot offers it to every stash entry
            // before it reports done.
            JOB_DELETE: begin
              if (match[0] || match[1]) begin
                rehome_position <= '0;
                state           <= ST_REHOME_NEXT;
              end else begin
                status_q <= stash_hit ? SYM_ST_DONE : SYM_ST_NOT_FOUND;
                state    <= ST_IDLE;
              end
            end

            default: begin
              status_q <= (match[0] || match[1] || stash_hit) ? SYM_ST_DONE : SYM_ST_NOT_FOUND;
              state    <= ST_IDLE;
            end
          endcase
        end

        // The old reference and attributes of the index are cleared before
        // the first table write. A failing insert never gets here, so it
        // leaves the state of the symbol that owns the index alone.
        ST_CLEAR: begin
          if (clear_done) begin
            state <= (!occupant_valid[0] || !occupant_valid[1]) ? ST_HEAD : ST_WALK_START;
          end
        end

        ST_WALK_START: begin
          depth <= '0;
          state <= ST_WALK_OWNER;
        end

        ST_WALK_OWNER: begin
          if (!walk_owner.valid) begin
            depth <= depth - 1'b1;
            state <= (depth == '0) ? ST_HEAD : ST_MOVE_READ;
          end else if (depth == KICK_W'(MAX_KICKS)) begin
            state <= ST_WALK_FAIL;
          end else begin
            state <= ST_WALK_DIRECTORY;
          end
        end

        ST_WALK_DIRECTORY: state <= ST_WALK_CHECK;

        ST_WALK_CHECK: begin
          if (revisit) begin
            state <= ST_WALK_FAIL;
          end else begin
            depth <= depth + 1'b1;
            state <= ST_WALK_OWNER;
          end
        end

        ST_WALK_FAIL: begin
          if (!walk_way) begin
            walk_way <= 1'b1;
            state    <= ST_WALK_START;
          end else if (job == JOB_REHOME) begin
            rehome_position <= rehome_position + 1'b1;
            state           <= ST_REHOME_NEXT;
          end else if (stash_full) begin
            status_q <= SYM_ST_FULL;
            state    <= ST_IDLE;
          end else begin
            state <= ST_STASH_PUT;
          end
        end

        ST_MOVE_READ: state <= ST_MOVE_WRITE;

        ST_MOVE_WRITE: begin
          depth <= depth - 1'b1;
          if (depth == '0) state <= ST_HEAD;
        end

        ST_HEAD: begin
          if (job == JOB_REHOME) begin
            state <= ST_STASH_CLEAR;
          end else begin
            status_q <= SYM_ST_DONE;
            state    <= ST_IDLE;
          end
        end

        ST_STASH_PUT: begin
          status_q <= SYM_ST_DONE;
          state    <= ST_IDLE;
        end

        ST_STASH_CLEAR: begin
          rehome_position <= rehome_position + 1'b1;
          state           <= ST_REHOME_NEXT;
        end

        ST_REHOME_NEXT: begin
          if (rehome_found) begin
            job             <= JOB_REHOME;
            rehome_position <= REHOME_W'(rehome_found_position);
            state           <= ST_FIND_OWNER;
          end else begin
            status_q <= SYM_ST_DONE;
            state    <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Working registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    case (state)
      ST_IDLE: begin
        job_key       <= cmd_data.key;
        job_idx       <= cmd_data.sym_idx;
        job_tick      <= cmd_data.tick_class;
        job_lot       <= cmd_data.lot_class;
        job_slot[0]   <= hash_symbol(1'b0, cmd_data.key);
        job_slot[1]   <= hash_symbol(1'b1, cmd_data.key);
        job_bad_index <= (32'(cmd_data.sym_idx) >= N_SYMBOLS);
      end

      ST_REHOME_NEXT: begin
        job_key       <= stash_read_entry.key;
        job_idx       <= stash_read_entry.sym_idx;
        job_tick      <= stash_read_entry.tick_class;
        job_lot       <= stash_read_entry.lot_class;
        job_slot[0]   <= hash_symbol(1'b0, stash_read_entry.key);
        job_slot[1]   <= hash_symbol(1'b1, stash_read_entry.key);
        job_bad_index <= 1'b0;
      end

      ST_FIND_OWNER: begin
        stash_hit <= stash_find_hit;
        stash_position <= stash_find_position;
      end

      ST_FIND_DIRECTORY0: begin
        occupant_valid[0] <= owner_rdata[0].valid;
        occupant_valid[1] <= owner_rdata[1].valid;
        occupant_idx[0]   <= owner_rdata[0].sym_idx;
        occupant_idx[1]   <= owner_rdata[1].sym_idx;
        idx_used          <= directory_rdata.valid;
      end

      ST_FIND_DIRECTORY1: begin
        match[0] <= occupant_valid[0] && directory_rdata.valid && (directory_rdata.key == job_key);
      end

      ST_MATCH: begin
        match[1] <= occupant_valid[1] && directory_rdata.valid && (directory_rdata.key == job_key);
      end

      ST_ACT: begin
        path_way[0]  <= occupant_valid[0];
        path_slot[0] <= occupant_valid[0] ? job_slot[1] : job_slot[0];
      end

      ST_WALK_START: begin
        path_way[0]  <= walk_way;
        path_slot[0] <= job_slot[walk_way];
      end

      ST_WALK_DIRECTORY: begin
        next_way  <= !path_way[depth];
        next_slot <= hash_symbol(!path_way[depth], directory_rdata.key);
      end

      ST_WALK_CHECK: begin
        path_way[depth+1'b1]  <= next_way;
        path_slot[depth+1'b1] <= next_slot;
      end

      default: ;
    endcase
  end

endmodule
