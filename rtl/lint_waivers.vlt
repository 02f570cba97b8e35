`verilator_config
// Register-map fields are 32 bits wide and only some bits are used, so the
// upper bits of write data are unused by design.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ajk_host_regs.v" -match "*s_axil_wdata*"

// The synchronizer's stages are reset asynchronously and shift a constant,
// which is the intended structure of a reset synchronizer.
lint_off -rule SYNCASYNCNET -file "*rtl/ajk_reset_sync.v"

// The cluster type configuration and the pass table's types have no reader in
// the build that leaves the cluster engine out.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ajk_top.v" -match "*cfg_type_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ajk_top.v" -match "*cfg_cpass_type*"

// Engines past the first have fewer than 256 edge entries and take only the
// low bits of their entry fields. Commit keeps every entry below the engine's
// depth, and the message unit's checker asserts it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ajk_msg.v" -match "*'seq_rd_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ajk_msg.v" -match "*'vnu_wr_entry'*"
