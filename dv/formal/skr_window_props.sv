// Bank rule of skr_window: a write never takes a bank that the read uses in that clock.
module skr_window_props #(
    parameter int unsigned NUM_WIN_BANKS = 16
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_flush,
    input logic                     i_bank_valid,
    input logic                     i_hold,
    input logic [NUM_WIN_BANKS-1:0] i_bank_mask,
    input logic [NUM_WIN_BANKS-1:0] i_read_en,
    input logic [NUM_WIN_BANKS-1:0] i_write_en,
    input logic [NUM_WIN_BANKS-1:0] i_queue_empty
);

  // CHECKS
  // A read that goes enables exactly the banks of its mask, none of them written, and a
  // write waits only behind a read that goes.
  logic exclusive_ok;
  logic read_ok;
  logic write_ok;

  assign exclusive_ok = !(|(i_read_en & i_write_en));
  assign read_ok = (i_read_en == ((i_bank_valid && !i_hold) ? i_bank_mask : '0));
  assign write_ok = ((~i_queue_empty & ~i_write_en) & ~i_read_en & ~(i_bank_valid ? i_bank_mask : '0))
      == '0;

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !i_flush) begin
      assert (exclusive_ok);
      assert (read_ok);
      assert (write_ok);
      cover (i_bank_valid && !i_hold && (|(i_write_en & ~i_bank_mask)));
      cover (i_bank_valid && i_hold);
    end
  end
`else
  a_bank_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) exclusive_ok)
  else $error("skr_window_props: a bank read and written in one clock");

  a_bank_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) read_ok)
  else $error("skr_window_props: read enables differ from the read's banks");

  // write_en is off in a clock of reset, which disable iff misses at the last edge of a reset.
  a_bank_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_rst_n |-> write_ok)
  else $error("skr_window_props: a write held from a bank the read leaves idle");
`endif

endmodule
