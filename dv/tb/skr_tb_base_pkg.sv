package skr_tb_base_pkg;

  // SHARED MEMORY
  import "DPI-C" function void skr_mem_clear();
  import "DPI-C" function void skr_mem_write_byte(
    input longint addr,
    input int value
  );
  import "DPI-C" function int skr_mem_read_byte(input longint addr);
  import "DPI-C" function void skr_mem_read_beat(
    input longint addr,
    output int unsigned data[4]
  );
  import "DPI-C" function void skr_mem_write_beat(
    input longint addr,
    input int unsigned data[4],
    input int strobes
  );
  import "DPI-C" function int skr_mem_load_pgm(
    input string path,
    input longint addr,
    input int pitch,
    input int fmt10
  );

  // RANDOM NUMBERS
  // Every random choice comes from this generator, so a seed gives the same
  // traffic in both simulators.
  function automatic int unsigned xorshift(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned seed_state(int unsigned seed, int unsigned stream);
    int unsigned state = seed * 32'h9E37_79B9 + stream * 32'h85EB_CA6B + 32'h2545_F491;
    if (state == 0) state = 1;
    repeat (4) void'(xorshift(state));
    return state;
  endfunction

  // uniform in [low, high]
  function automatic int unsigned pick(ref int unsigned state, input int unsigned low,
                                       input int unsigned high);
    if (high <= low) return low;
    return low + xorshift(state) % (high - low + 1);
  endfunction

  // TRAFFIC PROFILE
  typedef struct {
    int unsigned ready_percent;  // chance of ready in a clock, every channel
    int unsigned latency_min;    // AR to first R, last W to B
    int unsigned latency_max;
    int unsigned gap_percent;    // chance of a bubble between R beats or B responses
  } traffic_t;

  // RESULTS
  // Class methods are called, not expanded at each call site, which keeps
  // the compiled testbench small.
  class skr_tb_log;
    static int unsigned passed = 0;
    static int unsigned failed = 0;
    static int unsigned messages_left = 40;
    static string test_name = "none";
    static longint cycle = 0;

    static function void check(bit ok, string what);
      if (ok) begin
        passed++;
        return;
      end
      failed++;
      if (messages_left == 0) return;
      messages_left--;
      $display("ERROR: %0s: cycle %0d: %0s", test_name, cycle, what);
    endfunction

    static function void check_equal(longint seen, longint expected, string what);
      if (seen == expected) check(1, what);
      else check(0, $sformatf("%0s: seen 0x%0h, expected 0x%0h", what, seen, expected));
    endfunction
  endclass

  // APB REQUESTS
  typedef enum {
    APB_ACCESS,
    APB_RESET,
    APB_RESET_ACCESS,  // access phase in the first clock after reset
    APB_TIMED  // access phase at the rising edge that brings cycle to clocks
  } apb_kind_e;

  typedef struct {
    apb_kind_e   kind;
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strobes;
    int          clocks;
  } apb_request_t;

  // The testbench's APB process serves the queue in order and stores each
  // result under its ticket.
  class skr_tb_apb;
    static apb_request_t queue[$];
    static int unsigned issued = 0;
    static int unsigned served = 0;
    static logic [31:0] read_data[int];
    static bit error[int];
    static bit ready_first[int];

    static task request(input apb_kind_e kind, input bit write, input logic [11:0] addr,
                        input logic [31:0] data, input logic [3:0] strobes, input int clocks,
                        output logic [31:0] result, output bit slave_error,
                        output bit ready_at_first);
      int unsigned ticket = post(kind, write, addr, data, strobes, clocks);
      collect(ticket, result, slave_error, ready_at_first);
    endtask

    // Queues a request without waiting for it, so that several can go out
    // back to back.
    static function int unsigned post(input apb_kind_e kind, input bit write,
                                      input logic [11:0] addr, input logic [31:0] data,
                                      input logic [3:0] strobes, input int clocks);
      queue.push_back('{kind, write, addr, data, strobes, clocks});
      return issued++;
    endfunction

    static task collect(input int unsigned ticket, output logic [31:0] result,
                        output bit slave_error, output bit ready_at_first);
      wait (served > ticket);
      result = read_data.exists(ticket) ? read_data[ticket] : 0;
      slave_error = error.exists(ticket) ? error[ticket] : 0;
      ready_at_first = ready_first.exists(ticket) ? ready_first[ticket] : 0;
      read_data.delete(ticket);
      error.delete(ticket);
      ready_first.delete(ticket);
    endtask

    static task access (input bit write, input logic [11:0] addr, input logic [31:0] data,
                        input logic [3:0] strobes, output logic [31:0] result,
                        output bit slave_error);
      bit ready_at_first;
      request(APB_ACCESS, write, addr, data, strobes, 0, result, slave_error, ready_at_first);
    endtask

    static task write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strobes,
                      input bit expect_error);
      logic [31:0] ignored;
      bit slave_error;
      access (1, addr, data, strobes, ignored, slave_error);
      if (slave_error != expect_error)
        skr_tb_log::check(0, $sformatf("PSLVERR %0d on a write of 0x%03h", slave_error, addr));
    endtask

    static task read(input logic [11:0] addr, output logic [31:0] data, input bit expect_error);
      bit slave_error;
      access (0, addr, 0, 0, data, slave_error);
      if (slave_error != expect_error)
        skr_tb_log::check(0, $sformatf("PSLVERR %0d on a read of 0x%03h", slave_error, addr));
      if ($isunknown(data))
        skr_tb_log::check(0, $sformatf("read of 0x%03h gave unknown bits", addr));
    endtask

    static task expect_value(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask, input string what);
      logic [31:0] data;
      read(addr, data, 0);
      if ((data & mask) === (expected & mask)) skr_tb_log::check(1, what);
      else
        skr_tb_log::check(0, $sformatf(
                          "register 0x%03h %0s: read 0x%08h, expected 0x%08h (mask 0x%08h)",
                          addr,
                          what,
                          data,
                          expected,
                          mask
                          ));
    endtask
  endclass

endpackage
