// RESULTS
string test_name = "none";

function automatic void check(bit ok, string what);
  skr_tb_log::check(ok, what);
endfunction

function automatic void check_equal(longint seen, longint expected, string what);
  skr_tb_log::check_equal(seen, expected, what);
endfunction

task automatic finish_run();
  int unsigned failed = skr_tb_log::failed + u_check.errors;
  $display("%0s: %0d checks passed, %0d failed (%0d from the AXI checker)", test_name,
           skr_tb_log::passed, failed, u_check.errors);
  if (failed != 0 || skr_tb_log::passed == 0) begin
    $display("TEST FAILED: %0s", test_name);
    $fatal(1, "%0s failed", test_name);
  end
  $display("TEST PASSED: %0s", test_name);
  $finish;
endtask

// WATCHDOG
longint watchdog_limit = 5_000_000;

always @(posedge clk)
  if (cycle == watchdog_limit) begin
    check(0, $sformatf("watchdog: no end after %0d clocks", watchdog_limit));
    finish_run();
  end

// APB MASTER
// One process owns the APB and reset pins and serves requests in order, so
// the host and the test sequence share the bus.
int unsigned apb_rand = 1;

initial begin
  bit back_to_back = 0;  // the request at the head goes out right behind the last
  forever begin
    apb_request_t request;
    int waits;
    int unsigned ticket;
    wait (skr_tb_apb::queue.size() > 0);
    request = skr_tb_apb::queue.pop_front();
    ticket  = skr_tb_apb::served;
    waits   = 0;

    if (back_to_back) begin
      // setup phase in the clock after the last access phase
    end else if (request.kind == APB_RESET || request.kind == APB_RESET_ACCESS) begin
      @(posedge clk);
      rst_n <= 0;
      repeat (request.clocks) @(posedge clk);
      rst_n <= 1;
    end else if (request.kind == APB_TIMED) begin
      // Falling edges see a settled cycle count. The setup phase goes out
      // after the rising edge two before the target.
      @(negedge clk);
      if (cycle > request.clocks - 3)
        check(0, $sformatf(
              "APB access at 0x%03h asked for edge %0d at cycle %0d",
              request.addr,
              request.clocks,
              cycle
              ));
      while (cycle < request.clocks - 3) @(negedge clk);
      @(posedge clk);
    end else begin
      @(posedge clk);
    end

    if (request.kind != APB_RESET) begin
      psel <= 1;
      penable <= 0;
      pwrite <= request.write;
      paddr <= request.addr;
      pwdata <= request.write ? request.data : 32'(xorshift(apb_rand));
      pstrb <= request.write ? request.strobes : 4'h0;
      pprot <= 3'(xorshift(apb_rand));
      @(posedge clk);
      penable <= 1;
      @(posedge clk);
      skr_tb_apb::ready_first[ticket] = pready === 1'b1;
      while (pready !== 1'b1 && waits < 16) begin
        waits++;
        @(posedge clk);
      end
      if (request.kind != APB_RESET_ACCESS)
        check(waits == 0, $sformatf("APB access at 0x%03h took %0d wait states", request.addr, waits
              ));
      skr_tb_apb::read_data[ticket] = prdata;
      skr_tb_apb::error[ticket] = pslverr;

      // A timed request for two edges later keeps PSEL high. It must be
      // queued already, because a request posted in this time step may
      // reach this process only after the edge.
      back_to_back = request.kind == APB_TIMED && waits == 0 && skr_tb_apb::queue.size() > 0 &&
          skr_tb_apb::queue[0].kind == APB_TIMED && skr_tb_apb::queue[0].clocks == request.clocks + 2;
      if (!back_to_back) begin
        psel <= 0;
        penable <= 0;
      end
    end
    skr_tb_apb::served++;
  end
end

task automatic apb_request(input apb_kind_e kind, input bit write, input logic [11:0] addr,
                           input logic [31:0] data, input logic [3:0] strobes, input int clocks,
                           output logic [31:0] read_data, output bit error, output bit ready_first);
  skr_tb_apb::request(kind, write, addr, data, strobes, clocks, read_data, error, ready_first);
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strobes = 4'hF, input bit expect_error = 0);
  skr_tb_apb::write(addr, data, strobes, expect_error);
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                        input bit expect_error = 0);
  skr_tb_apb::read(addr, data, expect_error);
endtask

// A full write that the model sees too.
task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
  skr_tb_apb::write(addr, data, 4'hF, 0);
  skr_model_reg_write(int'(addr), int'(data));
endtask

task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  skr_tb_apb::read(addr, data, 0);
endtask

task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask = '1, input string what = "");
  skr_tb_apb::expect_value(addr, expected, mask, what);
endtask

task automatic settings_file(input string path);
  int file = $fopen(path, "r");
  string line;
  int offset, value;
  check(file != 0, {"cannot open settings ", path});
  if (file == 0) return;
  while ($fgets(
      line, file
  ) > 0) begin
    if (line.len() < 2 || line.getc(0) == "#") continue;
    if ($sscanf(line, "%h %h", offset, value) != 2) begin
      check(0, {"unparsed settings line: ", line});
      continue;
    end
    write_staged(12'(offset), value);
  end
  $fclose(file);
endtask

// EXPECTED RECORDS
int unsigned expected_words                                                         [$];
int          expected_records = 0;
int          expected_taken = 0;  // next expected record
bit          skips_allowed = 0;  // records may be missing because the ring filled
int          records_skipped = 0;
int          records_taken = 0;
bit          stage_full_expected = 0;  // a frame of these records overflows staging

task automatic expect_model_records();
  int count = skr_model_record_count();
  check(count >= 0, "model record count");
  for (int index = 0; index < count; index++)
    for (int word = 0; word < RECORD_WORDS; word++)
      expected_words.push_back(skr_model_record_word(index, word));
  expected_records += count;
  if (skr_model_stage_full() != 0) stage_full_expected = 1;
endtask

function automatic void clear_expected();
  expected_words.delete();
  expected_records = 0;
  expected_taken = 0;
  records_skipped = 0;
  records_taken = 0;
  stage_full_expected = 0;
endfunction

// 1 when the records from first on repeat those before it.
function automatic bit same_records(int first, int count);
  for (int index = 0; index < count * RECORD_WORDS; index++)
  if (expected_words[first*RECORD_WORDS+index] != expected_words[(first+count)*RECORD_WORDS+index])
    return 0;
  return 1;
endfunction

function automatic bit record_matches(int index, int unsigned words[RECORD_WORDS]);
  for (int word = 0; word < RECORD_WORDS; word++)
  if (words[word] != expected_words[index*RECORD_WORDS+word]) return 0;
  return 1;
endfunction

function automatic void score_record(int unsigned words[RECORD_WORDS], int ring_index);
  int found = -1;
  records_taken++;
  if (expected_taken >= expected_records) begin
    check(0, $sformatf(
          "record at ring index %0d beyond the %0d expected, header %08h %08h %08h %08h",
          ring_index,
          expected_records,
          words[0],
          words[1],
          words[2],
          words[3]
          ));
    return;
  end
  if (skips_allowed) begin
    for (int index = expected_taken; index < expected_records; index++)
    if (record_matches(index, words)) begin
      found = index;
      break;
    end
    if (found < 0) found = expected_taken;
    records_skipped += found - expected_taken;
    expected_taken = found;
  end

  for (int word = 0; word < RECORD_WORDS; word++)
  if (words[word] != expected_words[expected_taken*RECORD_WORDS+word]) begin
    check(0, $sformatf(
          "record %0d (ring index %0d) word %0d: seen 0x%08h, expected 0x%08h",
          expected_taken,
          ring_index,
          word,
          words[word],
          expected_words[expected_taken*RECORD_WORDS+word]
          ));
    break;
  end
  check(1, "record");
  expected_taken++;
endfunction

// HOST
// The host drains the ring over APB with random pauses, and scores every
// record it takes.
bit          host_on = 0;
bit          host_busy = 0;
int unsigned host_rand = 7;
int          host_delay_max = 200;
int          host_batch_max = 8;
int          host_read = 0;
int          most_fill = 0;  // largest ring fill the host has seen
longint      ring_base = 0;
int          ring_size = 0;
int          dump_file = 0;  // every record taken is written here while open

task automatic take_record(int index);
  int unsigned words[RECORD_WORDS];
  int unsigned beat[4];
  longint addr = ring_base + longint'(index) * RECORD_BYTES;
  for (int word = 0; word < RECORD_WORDS; word += 4) begin
    skr_mem_read_beat(addr + 4 * word, beat);
    for (int part = 0; part < 4; part++) words[word+part] = beat[part];
  end
  if (dump_file != 0)
    for (int word = 0; word < RECORD_WORDS; word++)
      $fwrite(dump_file, "%08h%s", words[word], word == RECORD_WORDS - 1 ? "\n" : " ");
  score_record(words, index);
endtask

task automatic host_poll(input int batch_max);
  logic [31:0] write_index;
  int taken = 0;
  host_busy = 1;
  reg_read(REG_RING_WR, write_index);
  if (ring_size > 0 && (int'(write_index[15:0]) - host_read + ring_size) % ring_size > most_fill)
    most_fill = (int'(write_index[15:0]) - host_read + ring_size) % ring_size;
  check(write_index[31:16] == 0 && int'(write_index) < ring_size, $sformatf(
        "RING_WR 0x%08h out of a ring of %0d", write_index, ring_size));
  while (host_read != int'(write_index[15:0]) && taken < batch_max && ring_size > 0) begin
    take_record(host_read);
    host_read = (host_read + 1) % ring_size;
    taken++;
  end
  if (taken > 0) apb_write(REG_RING_RD, 32'(host_read));
  host_busy = 0;
endtask

initial
  forever begin
    wait (host_on);
    repeat (pick(host_rand, 1, host_delay_max)) @(posedge clk);
    if (host_on) host_poll(pick(host_rand, 1, host_batch_max));
  end

task automatic host_stop();
  host_on = 0;
  wait (!host_busy);
endtask

// Takes every visible record.
task automatic host_drain();
  logic [31:0] write_index;
  host_stop();
  forever begin
    host_poll(1 << 30);
    reg_read(REG_RING_WR, write_index);
    if (int'(write_index[15:0]) == host_read) break;
  end
endtask
