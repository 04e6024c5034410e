`verilator_config

// the trackers decide data-buffer waits from the reservation handshake, so the free count is for observation only
lint_off -rule UNUSEDSIGNAL -file "*rtl/bz_home.v" -match "*db_free_lines*"

// the event decode looks at the opcode and flag fields of whole flits
lint_off -rule UNUSEDSIGNAL -file "*rtl/bz_ctrl_events.v"


// the egress data pointer is one bit wider than its values, and the 2-bit slot count widens into the sum's width
lint_off -rule WIDTHEXPAND -file "*rtl/bz_mesh_egress.v" -match "*expects 3 bits on the RHS, but RHS's SEL generates 2 bits*"
