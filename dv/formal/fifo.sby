[tasks]
flop3 depth3 prove
flop4 depth4 prove
ram4 ram4 prove
ram5 ram5 prove
halves4 halves4 prove
halves5 halves5 prove
flop4_cover depth4 cover
ram4_cover ram4 cover
halves4_cover halves4 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
depth3: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=3 -G WIDTH=8 --top fv_fifo skr_ram_pkg.sv skr_ram_1r1w.sv skr_fifo.sv skr_fifo_props.sv fv_fifo.sv
depth4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 -G WIDTH=8 --top fv_fifo skr_ram_pkg.sv skr_ram_1r1w.sv skr_fifo.sv skr_fifo_props.sv fv_fifo.sv
ram4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 -G WIDTH=1025 --top fv_fifo skr_ram_pkg.sv fv_ram_1r1w.sv skr_fifo.sv skr_fifo_props.sv fv_fifo.sv
ram5: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=5 -G WIDTH=820 --top fv_fifo skr_ram_pkg.sv fv_ram_1r1w.sv skr_fifo.sv skr_fifo_props.sv fv_fifo.sv
halves4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 -G WIDTH=2049 --top fv_fifo skr_ram_pkg.sv fv_ram_sp.sv fv_ram_1r1w.sv skr_fifo.sv skr_fifo_props.sv fv_fifo.sv
halves5: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=5 -G WIDTH=2049 --top fv_fifo skr_ram_pkg.sv fv_ram_sp.sv fv_ram_1r1w.sv skr_fifo.sv skr_fifo_props.sv fv_fifo.sv
prep -top fv_fifo

[files]
../../rtl/common/skr_ram_pkg.sv
../../rtl/common/skr_ram_1r1w.sv
../../rtl/common/skr_fifo.sv
fv_ram_1r1w.sv
fv_ram_sp.sv
skr_fifo_props.sv
fv_fifo.sv
