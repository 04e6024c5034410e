`verilator_config

// the request buffer's drain inputs have no source yet
lint_off -rule PINCONNECTEMPTY -file "*rtl/bz_home.v" -match "*drn_ready*"

// drain walk not built: it is the consumer of the idle slot and of the drain start pulse
lint_off -rule UNUSEDSIGNAL -file "*rtl/bz_home.v" -match "*idle_slot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bz_home.v" -match "*drain_start*"

// the trackers decide data-buffer waits from the reservation handshake, so the free count is for observation only
lint_off -rule UNUSEDSIGNAL -file "*rtl/bz_home.v" -match "*db_free_lines*"

// the event decode looks at the opcode and flag fields of whole flits
lint_off -rule UNUSEDSIGNAL -file "*rtl/bz_ctrl_events.v"

