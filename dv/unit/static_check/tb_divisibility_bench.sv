// =============================================================================
// tb_divisibility_bench.sv : one class table against a modulo reference
// =============================================================================

module tb_divisibility_bench #(
    parameter int unsigned W      = 64,
    parameter int unsigned SIZE_W = 64,
    parameter string       NAME   = "tick"
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int unsigned CLASSES = 16;
  localparam int unsigned STREAM_CYCLES = 160;
  localparam int unsigned RANDOM_SIZES = 300;
  localparam int unsigned LATENCY = 3;

  typedef logic [127:0] wide_t;

  typedef struct {
    longint unsigned effective;
    wide_t           size;
  } history_t;

  typedef struct {
    logic            valid;
    longint unsigned cycle;
    wide_t           value;
    int unsigned     class_index;
  } probe_t;

  logic              write_valid;
  logic [       3:0] write_class;
  logic [SIZE_W-1:0] write_size;
  logic              busy;
  logic [     W-1:0] value;
  logic [       3:0] value_class;
  logic              fail;

  pbr_divisibility #(
      .W      (W),
      .SIZE_W (SIZE_W),
      .CLASSES(CLASSES),
      .CLASS_W(4)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(write_valid),
      .write_class(write_class),
      .write_size (write_size),
      .busy       (busy),
      .value      (value),
      .value_class(value_class),
      .fail       (fail)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  history_t        history       [  CLASSES] [$];
  probe_t          probes        [LATENCY+2];
  longint unsigned cycle;
  logic            busy_before;
  wide_t           pending_size;
  int unsigned     pending_class;
  logic            pending;
  int unsigned     focus_class;
  logic            streaming;

  function automatic wide_t size_at(int unsigned class_index, longint unsigned at);
    wide_t size;
    size = 1;
    for (int k = 0; k < history[class_index].size(); k++) begin
      if (history[class_index][k].effective <= at) size = history[class_index][k].size;
    end
    return size;
  endfunction

  function automatic logic expected_fail(wide_t n, wide_t size);
    wide_t d;
    d = (size == 0) ? 1 : size;
    return (n % d) != 0;
  endfunction

  function automatic wide_t random_wide();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic wide_t to_width(wide_t n);
    return n & ((wide_t'(1) << W) - 1);
  endfunction

  // Values near multiples of the size, or anywhere
  function automatic wide_t pick_value(wide_t size);
    wide_t d;
    wide_t top;
    wide_t k;
    d   = (size == 0) ? 1 : size;
    top = (wide_t'(1) << W) - 1;
    k   = random_wide() % ((top / d) + 1);
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return top;
      2: return (top / d) * d;
      3: return to_width(d * k + 1);
      4: return to_width(d * k - 1);
      5: return to_width(d);
      6: return to_width(random_wide());
      default: return d * k;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and check, one value per cycle
  // ---------------------------------------------------------------------------
  int unsigned check_errors;
  int unsigned stuck_errors;

  assign errors = check_errors + stuck_errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle        <= 0;
      busy_before  <= 1'b0;
      value        <= '0;
      value_class  <= '0;
      checks       <= 0;
      check_errors <= 0;
      for (int s = 0; s <= LATENCY + 1; s++) probes[s].valid <= 1'b0;
    end else begin
      automatic probe_t probe;
      automatic int unsigned class_index;
      automatic wide_t n;

      cycle       <= cycle + 1;
      busy_before <= busy;

      // New constants apply from the first cycle with busy low
      if (busy_before && !busy && pending) begin
        history[pending_class].push_back('{effective: cycle, size: pending_size});
        pending = 1'b0;
      end

      // Result of the value driven three cycles ago
      if (probes[LATENCY+1].valid) begin
        automatic probe_t old = probes[LATENCY+1];
        automatic wide_t  size = size_at(old.class_index, old.cycle);
        checks <= checks + 1;
        if (fail !== expected_fail(old.value, size)) begin
          $error("%s: value %0d class %0d size %0d: fail %b expected %b", NAME, old.value,
                 old.class_index, size, fail, expected_fail(old.value, size));
          check_errors <= check_errors + 1;
        end
      end

      class_index = ($urandom_range(3) == 0) ? $urandom_range(CLASSES - 1) : focus_class;
      n = pick_value(size_at(class_index, cycle + 1));
      value <= W'(n);
      value_class <= 4'(class_index);
      probe = '{valid: streaming, cycle: cycle + 1, value: n, class_index: class_index};
      probes[1] <= probe;
      for (int s = 2; s <= LATENCY + 1; s++) probes[s] <= probes[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Size sequence
  // ---------------------------------------------------------------------------
  wide_t sizes[$];

  task automatic write_class_size(int unsigned class_index, wide_t size);
    int unsigned waited;
    @(posedge clk);
    write_valid <= 1'b1;
    write_class <= 4'(class_index);
    write_size  <= SIZE_W'(size);
    pending_size  = limit_size(size);
    pending_class = class_index;
    pending       = 1'b1;
    @(posedge clk);
    write_valid <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (busy && waited < 1000);
    if (waited >= 1000) begin
      $error("%s: busy stuck after size %0d", NAME, size);
      stuck_errors++;
    end
    repeat (2) @(posedge clk);
  endtask

  function automatic wide_t limit_size(wide_t size);
    return size & ((wide_t'(1) << SIZE_W) - 1);
  endfunction

  initial begin
    write_valid  = 1'b0;
    write_class  = '0;
    write_size   = '0;
    pending      = 1'b0;
    streaming    = 1'b0;
    focus_class  = 0;
    done         = 1'b0;
    stuck_errors = 0;
    for (int c = 0; c < CLASSES; c++) history[c].push_back('{effective: 0, size: 1});

    // Edge sizes: 0, small, powers of two and neighbours, the width edges
    sizes.push_back(0);
    for (int s = 1; s <= 17; s++) sizes.push_back(s);
    for (int k = 1; k < SIZE_W; k++) begin
      sizes.push_back(wide_t'(1) << k);
      sizes.push_back((wide_t'(1) << k) + 1);
      sizes.push_back((wide_t'(1) << k) - 1);
      sizes.push_back(wide_t'(3) << (k - 1));
    end
    sizes.push_back((wide_t'(1) << SIZE_W) - 1);
    sizes.push_back(100);
    sizes.push_back(1000);
    sizes.push_back(10000);
    sizes.push_back(625 << 7);
    for (int r = 0; r < RANDOM_SIZES; r++) begin
      case (r % 4)
        0: sizes.push_back(limit_size(random_wide()));
        1: sizes.push_back(limit_size(random_wide()) >> $urandom_range(SIZE_W - 1));
        2: sizes.push_back(limit_size((random_wide() | 1) << $urandom_range(SIZE_W - 1)));
        default: sizes.push_back($urandom_range(1, 5000));
      endcase
    end

    wait (start);
    @(posedge clk);
    streaming = 1'b1;

    // Sizes into random classes, each followed by a stream of values
    foreach (sizes[i]) begin
      focus_class = $urandom_range(CLASSES - 1);
      write_class_size(focus_class, sizes[i]);
      repeat (STREAM_CYCLES) @(posedge clk);
    end

    streaming = 1'b0;
    repeat (LATENCY + 2) @(posedge clk);
    done = 1'b1;
  end

endmodule
