`include "skr_tb_apb_master.svh"

// A full write that the model sees too.
task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
  skr_tb_apb::write(addr, data, 4'hF, 0);
  skr_model_reg_write(int'(addr), int'(data));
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
