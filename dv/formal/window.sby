[tasks]
banks
banks_cover
read
read_cover

[options]
banks: mode prove
read: mode bmc
read: depth 7
banks_cover: mode cover
banks_cover: depth 12
read_cover: mode cover
read_cover: depth 8

[engines]
banks: abc pdr
read: smtbmc yices
banks_cover: smtbmc boolector
read_cover: smtbmc boolector

[script]
banks: read_slang -D SYNTHESIS -D FORMAL --top fv_window skr_pkg.sv skr_window_pkg.sv skr_ram_pkg.sv skr_fifo.sv fv_ram_sp_free.sv skr_window_write.sv skr_window_read.sv skr_window_interp.sv skr_window.sv skr_window_props.sv fv_window.sv
banks_cover: read_slang -D SYNTHESIS -D FORMAL --top fv_window skr_pkg.sv skr_window_pkg.sv skr_ram_pkg.sv skr_fifo.sv fv_ram_sp_free.sv skr_window_write.sv skr_window_read.sv skr_window_interp.sv skr_window.sv skr_window_props.sv fv_window.sv
read: read_slang -D SYNTHESIS -D FORMAL --top fv_window_read skr_pkg.sv skr_window_pkg.sv skr_window_read.sv skr_window_read_props.sv fv_window_read.sv
read_cover: read_slang -D SYNTHESIS -D FORMAL --top fv_window_read skr_pkg.sv skr_window_pkg.sv skr_window_read.sv skr_window_read_props.sv fv_window_read.sv
banks: prep -top fv_window
banks_cover: prep -top fv_window
read: prep -top fv_window_read
read_cover: prep -top fv_window_read
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/pkg/skr_pkg.sv
../../rtl/window/skr_window_pkg.sv
../../rtl/common/skr_ram_pkg.sv
../../rtl/common/skr_fifo.sv
../../rtl/window/skr_window_write.sv
../../rtl/window/skr_window_read.sv
../../rtl/window/skr_window_interp.sv
../../rtl/window/skr_window.sv
fv_ram_sp_free.sv
skr_window_props.sv
skr_window_read_props.sv
fv_window.sv
fv_window_read.sv
