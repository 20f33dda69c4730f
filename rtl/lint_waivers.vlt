// ============================================================================
// lint_waivers.vlt : lint waivers, each with its reason
// ============================================================================

`verilator_config

// The include files hold every constant of the engine, and a module uses few
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// The scheduler queues need the FIFO flags only, not the count
lint_off -rule UNUSEDSIGNAL -file "*rtl/pipe/snd_sched_if.v" -match "*sif_*q_count*"

// No register field lies in the upper two bytes of the APB word
lint_off -rule UNUSEDSIGNAL -file "*rtl/mgmt/snd_regs.v" -match "*apb_pstrb*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mgmt/snd_regs.v" -match "*apb_pwdata*"
