module skr_tb_axi_mem
  import skr_pkg::*;
  import skr_tb_base_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                   i_arvalid,
    output logic                   o_arready,
    input  logic  [  AXI_ID_W-1:0] i_arid,
    input  addr_t                  i_araddr,
    input  logic  [           7:0] i_arlen,
    output logic                   o_rvalid,
    input  logic                   i_rready,
    output logic  [  AXI_ID_W-1:0] o_rid,
    output logic  [AXI_DATA_W-1:0] o_rdata,
    output logic  [           1:0] o_rresp,
    output logic                   o_rlast,

    input  logic                   i_awvalid,
    output logic                   o_awready,
    input  logic  [  AXI_ID_W-1:0] i_awid,
    input  addr_t                  i_awaddr,
    input  logic  [           7:0] i_awlen,
    input  logic                   i_wvalid,
    output logic                   o_wready,
    input  logic  [AXI_DATA_W-1:0] i_wdata,
    input  logic  [AXI_STRB_W-1:0] i_wstrb,
    input  logic                   i_wlast,
    output logic                   o_bvalid,
    input  logic                   i_bready,
    output logic  [  AXI_ID_W-1:0] o_bid,
    output logic  [           1:0] o_bresp
);

  typedef struct {
    longint     addr;
    int         len;
    logic [3:0] id;
    longint     due;
    logic [1:0] resp;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } beat_t;

  // SETTINGS
  traffic_t traffic = '{ready_percent: 100, latency_min: 1, latency_max: 1, gap_percent: 0};
  int unsigned rand_state = 1;
  int unsigned read_error_burst = 0;  // error on the n-th read burst, 1 first
  longint read_error_low = 0;  // error on any read burst touching [low, high)
  longint read_error_high = 0;
  int unsigned read_error_touch = 0;  // only the n-th burst touching the range, 1 first, 0 every one
  logic [1:0] read_error_resp = AXI_RESP_SLVERR;
  bit read_error_bad_id = 0;  // answer with a nonzero RID instead of an error code
  int unsigned write_error_burst = 0;
  longint write_error_low = 0;
  longint write_error_high = 0;
  logic [1:0] write_error_resp = AXI_RESP_SLVERR;
  bit aw_waits_for_w = 0;  // AWREADY only in a clock with WVALID high

  // HELD TRANSFERS
  longint aw_stall_addr = -1;  // AWREADY drops after a handshake at this address
  bit aw_stalled = 0;  // and stays low until the test clears this
  int unsigned response_hold = 0;  // write response n (1 first) waits for response_release
  bit response_release = 0;
  bit response_waiting = 0;  // the held response is next in line

  // STATISTICS
  longint cycle = 0;
  int unsigned read_bursts = 0;
  int unsigned write_bursts = 0;
  longint read_beats = 0;
  longint first_ar_cycle = -1;
  longint last_r_cycle = -1;
  int unsigned read_errors_sent = 0;
  int unsigned read_range_touches = 0;
  int unsigned write_errors_sent = 0;
  int unsigned responses_sent = 0;
  longint read_latency_sum = 0;
  int unsigned read_latency_picks = 0;

  burst_t read_queue[$];
  burst_t write_queue[$];
  burst_t response_queue[$];
  beat_t data_queue[$];
  int read_beat = 0;
  int write_beat = 0;

  // In the waiting mode WVALID gates AWREADY in the same clock. A
  // subordinate would register this path, but the gate keeps AWREADY low
  // in every clock without WVALID.
  logic awready_r;
  assign o_awready = awready_r && (!aw_waits_for_w || i_wvalid);

  function automatic bit chance(int unsigned percent);
    return pick(rand_state, 0, 99) < percent;
  endfunction

  function automatic bit touches(longint addr, int len, longint low, longint high);
    return high > low && addr < high && addr + 16 * (len + 1) > low;
  endfunction

  function automatic int outstanding();
    return read_queue.size() + write_queue.size() + response_queue.size() + data_queue.size() +
        int'(o_rvalid) + int'(o_bvalid);
  endfunction

  function automatic void restart_counts();
    read_bursts = 0;
    write_bursts = 0;
    read_beats = 0;
    first_ar_cycle = -1;
    last_r_cycle = -1;
    responses_sent = 0;
    read_latency_sum = 0;
    read_latency_picks = 0;
    read_range_touches = 0;
  endfunction

  function automatic real mean_read_latency();
    return read_latency_picks == 0 ? 0.0 : real'(read_latency_sum) / read_latency_picks;
  endfunction

  always @(posedge i_clk) begin
    burst_t burst;
    int unsigned words[4];
    logic [AXI_DATA_W-1:0] data;
    bit held;
    bit hit;

    cycle++;
    if (!i_rst_n) begin
      read_queue.delete();
      write_queue.delete();
      response_queue.delete();
      data_queue.delete();
      read_beat  = 0;
      write_beat = 0;
      o_arready <= 0;
      o_rvalid  <= 0;
      awready_r <= 0;
      o_wready  <= 0;
      o_bvalid  <= 0;
      aw_stalled = 0;
    end else begin

      // READ ADDRESS
      if (o_arready && i_arvalid) begin
        read_bursts++;
        if (first_ar_cycle < 0) first_ar_cycle = cycle;
        burst.addr = longint'(i_araddr);
        burst.len  = int'(i_arlen);
        burst.id   = i_arid;
        burst.due  = cycle + pick(rand_state, traffic.latency_min, traffic.latency_max);
        burst.resp = AXI_RESP_OKAY;
        read_latency_sum += burst.due - cycle;
        read_latency_picks++;
        hit = touches(burst.addr, burst.len, read_error_low, read_error_high);
        if (hit) read_range_touches++;
        if (read_error_touch != 0 && read_range_touches != read_error_touch) hit = 0;
        if (read_bursts == read_error_burst || hit) begin
          burst.resp = read_error_resp;
          if (read_error_bad_id) burst.id = ~i_arid;
        end
        read_queue.push_back(burst);
      end
      o_arready <= read_queue.size() < 32 && chance(traffic.ready_percent);

      // READ DATA
      if (o_rvalid && i_rready) begin
        read_beats++;
        last_r_cycle = cycle;
        if (o_rlast) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
      if (!o_rvalid || i_rready) begin
        if (read_queue.size() > 0 && read_queue[0].due <= cycle && !chance(
                traffic.gap_percent
            )) begin
          burst = read_queue[0];
          skr_mem_read_beat(burst.addr + 16 * read_beat, words);
          for (int word = 0; word < 4; word++) data[32*word+:32] = words[word];
          o_rvalid <= 1;
          o_rdata <= data;
          o_rid <= burst.id;
          o_rresp <= burst.id != 0 ? AXI_RESP_OKAY : burst.resp;
          o_rlast <= read_beat == burst.len;
          if (burst.resp != AXI_RESP_OKAY && read_beat == 0) read_errors_sent++;
        end else begin
          o_rvalid <= 0;
        end
      end

      // WRITE ADDRESS AND DATA
      if (o_awready && i_awvalid) begin
        write_bursts++;
        if (longint'(i_awaddr) == aw_stall_addr) aw_stalled = 1;
        burst.addr = longint'(i_awaddr);
        burst.len  = int'(i_awlen);
        burst.id   = i_awid;
        burst.due  = 0;
        burst.resp = AXI_RESP_OKAY;
        if (write_bursts == write_error_burst || touches(
                burst.addr, burst.len, write_error_low, write_error_high
            ))
          burst.resp = write_error_resp;
        write_queue.push_back(burst);
      end
      if (o_wready && i_wvalid) data_queue.push_back('{data: i_wdata, strb: i_wstrb});
      awready_r <= !aw_stalled && write_queue.size() < 32 && chance(traffic.ready_percent);
      o_wready  <= data_queue.size() < 64 && chance(traffic.ready_percent);

      // A failed burst leaves memory untouched.
      while (write_queue.size() > 0 && data_queue.size() > 0) begin
        burst = write_queue[0];
        if (burst.resp == AXI_RESP_OKAY) begin
          for (int word = 0; word < 4; word++) words[word] = data_queue[0].data[32*word+:32];
          skr_mem_write_beat(burst.addr + 16 * write_beat, words, int'(data_queue[0].strb));
        end
        void'(data_queue.pop_front());
        if (write_beat == burst.len) begin
          burst.due = cycle + pick(rand_state, traffic.latency_min, traffic.latency_max);
          response_queue.push_back(burst);
          void'(write_queue.pop_front());
          write_beat = 0;
        end else begin
          write_beat++;
        end
      end

      // WRITE RESPONSE
      if (o_bvalid && i_bready) begin
        void'(response_queue.pop_front());
        responses_sent++;
      end
      if (!o_bvalid || i_bready) begin
        // A released response goes out at once, so its clock is known.
        held = response_hold == responses_sent + 1;
        response_waiting = held && !response_release && response_queue.size() > 0;
        if (response_queue.size() > 0 && (held ? response_release :
            response_queue[0].due <= cycle && !chance(
                traffic.gap_percent
            ))) begin
          o_bvalid <= 1;
          o_bid <= response_queue[0].id;
          o_bresp <= response_queue[0].resp;
          if (response_queue[0].resp != AXI_RESP_OKAY) write_errors_sent++;
        end else begin
          o_bvalid <= 0;
        end
      end
    end
  end

endmodule
