`verilator_config
// Register-map fields are 32 bits wide and only some bits are used, so the
// upper bits of write data are unused by design.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ajk_host_regs.v" -match "*s_axil_wdata*"
