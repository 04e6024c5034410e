`verilator_config

// the trackers decide data-buffer waits from the reservation handshake, so the free count is for observation only
lint_off -rule UNUSEDSIGNAL -file "*rtl/bz_home.v" -match "*db_free_lines*"

// the event decode looks at the opcode and flag fields of whole flits
lint_off -rule UNUSEDSIGNAL -file "*rtl/bz_ctrl_events.v"

