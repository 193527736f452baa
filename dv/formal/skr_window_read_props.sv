// Bank rule of skr_window_read: every pixel of a read finds its quad in the one word its bank reads.
module skr_window_read_props #(
    parameter  int unsigned READ_PIX      = 16,
    parameter  int unsigned NUM_WIN_BANKS = 16,
    parameter  int unsigned BANK_ADDR_W   = 10,
    localparam int unsigned BANK_W        = $clog2(NUM_WIN_BANKS)
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_flush,
    input logic                                      i_valid,      // bank stage inputs hold a read
    input logic [     READ_PIX-1:0][     BANK_W-1:0] i_pix_bank,
    input logic [     READ_PIX-1:0][BANK_ADDR_W-1:0] i_pix_addr,
    input logic [NUM_WIN_BANKS-1:0]                  i_bank_mask,
    input logic [NUM_WIN_BANKS-1:0][BANK_ADDR_W-1:0] i_bank_addr
);

  // CHECKS
  // Two pixels in one bank must want the same word, and that word is the one the bank
  // is given, so no bank is read twice in a clock.
  logic [READ_PIX-1:0] shared_ok;
  logic [READ_PIX-1:0] served_ok;

  always_comb begin
    for (int pix = 0; pix < READ_PIX; pix++) begin
      shared_ok[pix] = 1'b1;
      for (int other = 0; other < READ_PIX; other++) begin
        if ((i_pix_bank[pix] == i_pix_bank[other]) && (i_pix_addr[pix] != i_pix_addr[other]))
          shared_ok[pix] = 1'b0;
      end
      served_ok[pix] = i_bank_mask[i_pix_bank[pix]] &&
          (i_bank_addr[i_pix_bank[pix]] == i_pix_addr[pix]);
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !i_flush && i_valid) begin
      assert (&shared_ok);
      assert (&served_ok);
      cover ((i_pix_bank[0] == i_pix_bank[5]) && (i_pix_bank[3] == i_pix_bank[12]));
      cover ($countones(i_bank_mask) == 9);
    end
  end
`else
  a_bank_one_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> &shared_ok)
  else $error("skr_window_read_props: two quads of one bank in a read");

  a_bank_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_valid |-> &served_ok)
  else $error("skr_window_read_props: a pixel's quad is not the word its bank reads");
`endif

endmodule
