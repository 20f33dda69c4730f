// ============================================================================
// lint_waivers.vlt : lint waivers, each with its reason
// ============================================================================

`verilator_config

// The include files hold every constant of the engine, and a module uses few
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// The scheduler queues need the FIFO flags only, not the count
lint_off -rule UNUSEDSIGNAL -file "*rtl/pipe/snd_sched_if.v" -match "*sif_*q_count*"

// The served codeword queue never refuses, because a read is served only
// while the queue is empty, and its checker holds it to that
lint_off -rule UNUSEDSIGNAL -file "*rtl/pipe/snd_sched_if.v" -match "*sif_srvq_ready*"

// The tracker accept interface is observed by the testbench and has no
// consumer inside the engine
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/snd_top.v" -match "*acc_*"

// So is the line and entry of a read looked up in the retained line cache,
// and the flag of a patrol fill repaired from it
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/snd_top.v" -match "*ret_line*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/snd_top.v" -match "*ret_id*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/snd_top.v" -match "*ret_repair_valid*"

// The port's admission event and the room of the class intakes are observed
// by the testbench, and the admission unit takes the event on other pins
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/snd_top.v" -match "*adm_held*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/snd_top.v" -match "*room*"

// A codeword from the encoder has no error, so its check devices are not
// needed to recover the line
lint_off -rule UNUSEDSIGNAL -file "*rtl/ecc/snd_ecc_extract.v" -match "*in_codeword*"

// Cache, protection and QoS attributes do not change what the engine does
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/snd_top.v" -match "*axi_awcache*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/snd_top.v" -match "*axi_awprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/snd_top.v" -match "*axi_awqos*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/snd_top.v" -match "*axi_arcache*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/snd_top.v" -match "*axi_arprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/snd_top.v" -match "*axi_arqos*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/snd_top.v" -match "*apb_pprot*"

// The constant GF functions are included in several modules, and each
// function's own result variable is reported as hiding the function
lint_off -rule VARHIDDEN -file "*rtl/include/snd_gf.vh" -match "*"
