[tasks]
cap cap_design induction
cap_cover cap_design reach
bound bound_design induction
bound_cover bound_design reach

[options]
induction: mode prove
induction: depth 2
reach: mode cover
cap_cover: depth 24
bound_cover: depth 20

[engines]
induction: smtbmc bitwuzla
reach: smtbmc yices

[script]
cap_design: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 --top fv_kp_queue skr_pkg.sv skr_ram_pkg.sv fv_ram_1r1w.sv skr_fifo.sv skr_kp_queue.sv skr_kp_queue_props.sv fv_kp_queue.sv
bound_design: read_slang -D SYNTHESIS -D FORMAL -D FV_KP_BOUND -G DEPTH=8 -G CAP=1 -G COLS=2 --top fv_kp_queue skr_pkg.sv skr_ram_pkg.sv fv_ram_1r1w.sv skr_fifo.sv skr_kp_queue.sv skr_kp_queue_props.sv fv_kp_queue.sv
prep -top fv_kp_queue

[files]
../../rtl/pkg/skr_pkg.sv
../../rtl/common/skr_ram_pkg.sv
../../rtl/common/skr_fifo.sv
../../rtl/seq/skr_kp_queue.sv
fv_ram_1r1w.sv
skr_kp_queue_props.sv
fv_kp_queue.sv
