[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top fv_capture_ctrl skr_pkg.sv skr_detect_pkg.sv skr_capture_ctrl.sv fv_capture_ctrl.sv
prep -top fv_capture_ctrl

[files]
../../../../rtl/pkg/skr_pkg.sv
../../../../rtl/detect/skr_detect_pkg.sv
../../../../rtl/detect/skr_capture_ctrl.sv
fv_capture_ctrl.sv
