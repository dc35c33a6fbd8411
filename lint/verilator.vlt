`verilator_config

// The shared include files define every width, code and stage index of the
// block, and each unit includes them whole but uses only some. Verilator does
// not apply a file waiver to included text, so these go by name.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'DEM_*'"

// The host build has no learn unit, so there the outputs of the update engine
// and the command unit to it, and the select-stage key, have no load.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dem_top.v" -match "*'upd_ins_ready'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dem_top.v" -match "*'upd_lrn_done'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dem_top.v" -match "*'upd_lrn_release'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dem_top.v" -match "*'top_key_s'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dem_top.v" -match "*'cmd_lrn_*'"

// The migration engine's walk position has no reader in the block.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dem_top.v" -match "*'mig_bucket'"

// The top's bound checker samples the internal reset to check that the ports
// are quiet while it is asserted.
lint_off -rule SYNCASYNCNET -file "*rtl/dem_reset_sync.v" -match "*'dem_top.u_reset_sync.sync_second'"

// The stateful stage's include file is shared in the same way by its units.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'SFU_*'"

// The stage's top gates the idle input cycle flag with the internal reset, so
// the command unit sees no idle cycle while the stage is in reset, and its
// bound checker samples the same reset.
lint_off -rule SYNCASYNCNET -file "*rtl/dem_reset_sync.v" -match "*'dem_sfu_top.u_reset_sync.sync_second'"
