// Cover points of the sequencer: refused starts, held and waiting starts, narrow stripes.
module skr_cover_seq
  import skr_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_refuse,
    input cfg_code_e       i_cfg_code,
    input logic            i_drain_wait,
    input logic            i_held,
    input logic            i_overrun,
    input logic            i_cmd_taken,
    input dim_t            i_cmd_width,
    input logic      [9:0] i_stripe_w
);

  // CONFIGURATION CHECK CODES
  // CFG_RING_INDEX gets no point, because the index rules keep both indices
  // below the ring size, so no start from the ports can fail that check.
  c_refuse_frame_w :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_FRAME_W);
  c_refuse_frame_h :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_FRAME_H);
  c_refuse_format :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_FORMAT);
  c_refuse_octaves :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_OCTAVES);
  c_refuse_stripe_w :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_STRIPE_W);
  c_refuse_in_align :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_IN_ALIGN);
  c_refuse_base_align :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_BASE_ALIGN);
  c_refuse_ring_align :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_RING_ALIGN);
  c_refuse_ring_size :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_RING_SIZE);
  c_refuse_kernel0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_KERNEL0);
  c_refuse_kernel1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_KERNEL1);
  c_refuse_stage :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_STAGE);
  c_refuse_stage_ring :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_STAGE_RING);
  c_refuse_stage_base :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_STAGE_BASE);
  c_refuse_stage_input :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_cfg_code == CFG_STAGE_INPUT);

  // A code added to cfg_code_e after CFG_STAGE_INPUT leaves this point unhit,
  // so the coverage target names the list above as incomplete.
  cfg_code_e last_code;

  initial last_code = last_code.last();

  c_every_code_listed :
  cover property (@(posedge i_clk) last_code == CFG_STAGE_INPUT);

  // STARTS
  c_drain_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_wait);
  c_held_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_held);
  c_start_overrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_overrun);

  // STRIPES
  c_narrow_stripe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_taken && i_cmd_width < dim_t'(i_stripe_w));

endmodule

bind skr_seq skr_cover_seq u_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_refuse    (o_refuse),
    .i_cfg_code  (o_cfg_code),
    .i_drain_wait(o_drain_wait),
    .i_held      (o_held),
    .i_overrun   (o_err_set[skr_pkg::ERR_START_OVERRUN]),
    .i_cmd_taken (o_cmd_valid && i_cmd_ready),
    .i_cmd_width (o_cmd.width),
    .i_stripe_w  (i_cfg.stripe_w)
);
