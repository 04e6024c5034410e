`verilator_config

// the proof wrapper compares and counts its narrow indices against integer loop variables and parameters
lint_off -rule WIDTHEXPAND -file "*formal/rb/bz_rb_order_fv.sv"
lint_off -rule WIDTHTRUNC -file "*formal/rb/bz_rb_order_fv.sv"

// the request model keeps kinds, indices and cycle and address offsets in int, so its 2-bit kind
// constants and narrow indices widen to int and its offsets widen into 36-bit addresses
lint_off -rule WIDTHEXPAND -file "*dv/unit/rb/bz_rb_tb.sv"
