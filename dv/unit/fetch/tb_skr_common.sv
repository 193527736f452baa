// Random test of the FIFO and both RAM wrappers against behavioural references.
module tb_skr_common;

  localparam int unsigned NUM_CYCLES = 20000;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int errors;
  int shape_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    rst_n  = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (NUM_CYCLES) @(posedge clk);
    if (u_fifo_flops.full_cycles == 0 || u_fifo_ram.full_cycles == 0 ||
        u_fifo_ram_pow2.full_cycles == 0 || u_fifo_halves.full_cycles == 0 ||
        u_fifo_halves_odd.full_cycles == 0 || u_fifo_two_port.full_cycles == 0)
      errors++;
    errors += shape_errors;
    // A flush must have met a FIFO holding entries, with a push or pop in the same clock.
    if (u_fifo_flops.busy_flushes == 0 || u_fifo_ram.busy_flushes == 0 ||
        u_fifo_ram_pow2.busy_flushes == 0 || u_fifo_halves.busy_flushes == 0 ||
        u_fifo_halves_odd.busy_flushes == 0 || u_fifo_two_port.busy_flushes == 0)
      errors++;
    if (errors == 0) $display("PASS tb_skr_common");
    else $fatal(1, "FAIL tb_skr_common: %0d errors", errors);
    $finish;
  end

  // SHAPE CHOICE
  // Tilings of the design's arrays and of the planned merge stores, worked out by
  // hand from the rule in skr_ram_pkg.
  task automatic check_shape(input string name, input int unsigned depth, input int unsigned width,
                             input bit is_1r1w, input skr_ram_pkg::shape_e expected,
                             input int unsigned expected_count);
    skr_ram_pkg::shape_e shape;
    int unsigned count;
    shape = skr_ram_pkg::choose_shape(depth, width, is_1r1w);
    count = skr_ram_pkg::tile_count(shape, depth, width);
    $display("shape %s %0dx%0d: %s x %0d", name, depth, width, shape.name(), count);
    if (shape != expected || count != expected_count) begin
      shape_errors++;
      $error("shape %s: %s x %0d, expected %s x %0d", name, shape.name(), count, expected.name(),
             expected_count);
    end
  endtask

  initial begin
    shape_errors = 0;
    check_shape("window bank", 760, 192, 1'b0, skr_ram_pkg::FAKERAM7_256X256, 3);
    check_shape("window staging", 296, 96, 1'b0, skr_ram_pkg::FAKERAM_256X128, 2);
    check_shape("base line half", 156, 960, 1'b0, skr_ram_pkg::FAKERAM7_256X256, 4);
    check_shape("DoG line", 256, 680, 1'b1, skr_ram_pkg::FAKEREGFILE_32X46, 120);
    check_shape("candidate queue", 64, 2153, 1'b1, skr_ram_pkg::FAKEREGFILE_32X46, 94);
    check_shape("snapshots", 32, 2125, 1'b1, skr_ram_pkg::FAKEREGFILE_32X46, 47);
    check_shape("refine results", 64, 216, 1'b1, skr_ram_pkg::FAKEREGFILE_32X46, 10);
    check_shape("keypoint queue", 512, 227, 1'b1, skr_ram_pkg::FAKEREGFILE_32X46, 80);
    check_shape("merge keys", 5462, 36, 1'b0, skr_ram_pkg::FAKERAM7_2048X39, 3);
    check_shape("merge keys one a word", 16384, 12, 1'b0, skr_ram_pkg::FAKERAM_512X8, 64);
    check_shape("merge copy", 72, 128, 1'b1, skr_ram_pkg::FAKEREGFILE_32X46, 9);
    check_shape("merge copy one-port", 72, 128, 1'b0, skr_ram_pkg::FAKERAM7_128X64, 2);
  end

  // FIFO CHECKS
  tb_fifo_check #(
      .DEPTH(5),
      .WIDTH(8)
  ) u_fifo_flops (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_errors()
  );

  tb_fifo_check #(
      .DEPTH(300),
      .WIDTH(64)
  ) u_fifo_ram (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_errors()
  );

  tb_fifo_check #(
      .DEPTH(128),
      .WIDTH(128)
  ) u_fifo_ram_pow2 (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_errors()
  );

  // Halves of 2,304 bits would be flops, so this one stays in a two-port RAM.
  tb_fifo_check #(
      .DEPTH(33),
      .WIDTH(144)
  ) u_fifo_two_port (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_errors()
  );

  // Halves of 5,000 and 4,500 bits, each over the flop limit, so these are one-port halves.
  tb_fifo_check #(
      .DEPTH(100),
      .WIDTH(100)
  ) u_fifo_halves (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_errors()
  );

  tb_fifo_check #(
      .DEPTH(101),
      .WIDTH(90)
  ) u_fifo_halves_odd (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_errors()
  );

  // RAM CHECKS
  tb_ram_sp_check #(
      .DEPTH(100),
      .WIDTH(16)
  ) u_sp_flops (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_errors()
  );

  tb_ram_sp_check #(
      .DEPTH(624),
      .WIDTH(32)
  ) u_sp_macro_deep (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_errors()
  );

  tb_ram_sp_check #(
      .DEPTH(100),
      .WIDTH(300)
  ) u_sp_macro_wide (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_errors()
  );

  tb_ram_sp_check #(
      .DEPTH(16384),
      .WIDTH(12)
  ) u_sp_macro_rows (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_errors()
  );

  tb_ram_1r1w_check #(
      .DEPTH(40),
      .WIDTH(16)
  ) u_1r1w_flops (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_errors()
  );

  tb_ram_1r1w_check #(
      .DEPTH(200),
      .WIDTH(100)
  ) u_1r1w_macro (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_errors()
  );

  always @(posedge clk) begin
    errors = u_fifo_flops.errors + u_fifo_ram.errors + u_fifo_ram_pow2.errors +
        u_fifo_halves.errors + u_fifo_halves_odd.errors + u_fifo_two_port.errors +
        u_sp_flops.errors + u_sp_macro_deep.errors + u_sp_macro_wide.errors + u_sp_macro_rows.errors +
        u_1r1w_flops.errors + u_1r1w_macro.errors;
  end

  final begin
    $display("fifo clocks full: %0d %0d %0d %0d %0d %0d", u_fifo_flops.full_cycles,
             u_fifo_ram.full_cycles, u_fifo_ram_pow2.full_cycles, u_fifo_two_port.full_cycles,
             u_fifo_halves.full_cycles, u_fifo_halves_odd.full_cycles);
    $display("fifo flushes with entries: %0d %0d %0d %0d %0d %0d", u_fifo_flops.busy_flushes,
             u_fifo_ram.busy_flushes, u_fifo_ram_pow2.busy_flushes, u_fifo_two_port.busy_flushes,
             u_fifo_halves.busy_flushes, u_fifo_halves_odd.busy_flushes);
    $display("fifo pops: %0d %0d %0d %0d %0d %0d, ram reads: %0d %0d %0d %0d %0d",
             u_fifo_flops.pops, u_fifo_ram.pops, u_fifo_ram_pow2.pops, u_fifo_two_port.pops,
             u_fifo_halves.pops, u_fifo_halves_odd.pops, u_sp_flops.reads, u_sp_macro_deep.reads,
             u_sp_macro_wide.reads, u_1r1w_flops.reads, u_1r1w_macro.reads);
  end

endmodule

// FIFO against a queue, with phases of high and low push and pop rates and rare flushes.
module tb_fifo_check #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output int   o_errors
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               flush;
  logic               push;
  logic [  WIDTH-1:0] data;
  logic               full;
  logic               pop;
  logic [  WIDTH-1:0] head;
  logic               empty;
  logic [COUNT_W-1:0] count;
  logic [  WIDTH-1:0] model        [$];
  int                 errors;
  int                 pops;
  int                 full_cycles;
  int                 busy_flushes;
  int                 push_pct;
  int                 pop_pct;
  int                 cycle;
  logic               pop_next;

  skr_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(flush),
      .i_push (push),
      .i_data (data),
      .o_full (full),
      .i_pop  (pop),
      .o_data (head),
      .o_empty(empty),
      .o_count(count)
  );

  initial begin
    errors = 0;
    pops = 0;
    full_cycles = 0;
    busy_flushes = 0;
    cycle = 0;
    flush = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    data = '0;
  end

  assign o_errors = errors;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      model.delete();
      flush <= 1'b0;
      push  <= 1'b0;
      pop   <= 1'b0;
    end else begin
      // check the state seen in this clock
      if (count != COUNT_W'(model.size())) begin
        errors++;
        $error("fifo %0d: count %0d, expected %0d", DEPTH, count, model.size());
      end
      if (empty != (model.size() == 0)) begin
        errors++;
        $error("fifo %0d: empty %0d with %0d entries", DEPTH, empty, model.size());
      end
      if (full != (model.size() == DEPTH)) begin
        errors++;
        $error("fifo %0d: full %0d with %0d entries", DEPTH, full, model.size());
      end
      if (!empty && (model.size() != 0) && (head != model[0])) begin
        errors++;
        $error("fifo %0d: head %h, expected %h", DEPTH, head, model[0]);
      end

      if (full) full_cycles++;

      // apply this clock's transfer to the model
      if (flush) begin
        if (model.size() != 0 && (push || pop)) busy_flushes++;
        model.delete();
      end else begin
        if (pop) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) model.push_back(data);
      end

      // next transfer
      cycle++;
      if (cycle % 500 == 0) begin
        push_pct = $urandom_range(100);
        pop_pct  = $urandom_range(100);
      end
      pop_next = (model.size() != 0) && ($urandom_range(99) < pop_pct);
      flush <= ($urandom_range(1999) == 0);
      push  <= ($urandom_range(99) < push_pct) && (model.size() < DEPTH);
      pop   <= pop_next;
      data  <= WIDTH'({$urandom, $urandom, $urandom, $urandom});
    end
  end

  initial begin
    push_pct = 50;
    pop_pct  = 50;
  end

endmodule

// One-port RAM against an array.
module tb_ram_sp_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 16
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output int   o_errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model        [DEPTH];
  logic              written      [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              expect_valid;
  int                errors;
  int                reads;

  // A tiling of several rows gives zero until its first read.
  localparam skr_ram_pkg::shape_e SHAPE = skr_ram_pkg::choose_shape(DEPTH, WIDTH, 1'b0);
  localparam bit ZERO_FIRST = (DEPTH * WIDTH > skr_ram_pkg::FLOP_BITS) && (skr_ram_pkg::tile_rows(
      SHAPE, DEPTH
  ) > 1);

  skr_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  initial begin
    errors = 0;
    reads = 0;
    expect_valid = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int i = 0; i < DEPTH; i++) written[i] = 1'b0;
  end

  assign o_errors = errors;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // read data holds until the next read
      if (expect_valid && (rdata !== expected)) begin
        errors++;
        $error("ram_sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end
      if (ZERO_FIRST && (reads == 0) && (rdata !== '0)) begin
        errors++;
        $error("ram_sp %0dx%0d: read data %h before the first read", DEPTH, WIDTH, rdata);
      end
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
      if (en && !we) begin
        expect_valid = written[addr];
        expected = model[addr];
        reads++;
      end
    end
    en <= i_rst_n && ($urandom_range(3) != 0);
    we <= ($urandom_range(1) == 0);
    addr <= ADDR_W'($urandom_range(DEPTH - 1));
    wdata <= WIDTH'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
  end

endmodule

// Two-port RAM against an array, never reading the address being written.
module tb_ram_1r1w_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 16
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output int   o_errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] model        [DEPTH];
  logic              written      [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              expect_valid;
  logic [ADDR_W-1:0] next_rd_addr;
  logic [ADDR_W-1:0] next_wr_addr;
  int                errors;
  int                reads;

  localparam skr_ram_pkg::shape_e SHAPE = skr_ram_pkg::choose_shape(DEPTH, WIDTH, 1'b1);
  localparam bit ZERO_FIRST = (DEPTH * WIDTH > skr_ram_pkg::FLOP_BITS) && (skr_ram_pkg::tile_rows(
      SHAPE, DEPTH
  ) > 1);

  skr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  initial begin
    errors = 0;
    reads = 0;
    expect_valid = 1'b0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    for (int i = 0; i < DEPTH; i++) written[i] = 1'b0;
  end

  assign o_errors = errors;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (expect_valid && (rd_data !== expected)) begin
        errors++;
        $error("ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
      end
      if (ZERO_FIRST && (reads == 0) && (rd_data !== '0)) begin
        errors++;
        $error("ram_1r1w %0dx%0d: read data %h before the first read", DEPTH, WIDTH, rd_data);
      end
      if (rd_en) begin
        expect_valid = written[rd_addr];
        expected = model[rd_addr];
        reads++;
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end
    next_rd_addr = ADDR_W'($urandom_range(DEPTH - 1));
    next_wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
    if (next_wr_addr == next_rd_addr) next_wr_addr = (next_rd_addr == 0) ? 1 : next_rd_addr - 1;
    rd_en   <= i_rst_n && ($urandom_range(2) != 0);
    wr_en   <= i_rst_n && ($urandom_range(2) != 0);
    rd_addr <= next_rd_addr;
    wr_addr <= next_wr_addr;
    wr_data <= WIDTH'({$urandom, $urandom, $urandom, $urandom});
  end

endmodule
