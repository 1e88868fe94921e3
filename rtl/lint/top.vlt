`verilator_config
// The memory masters and the M2S and S2M channels belong to units that are
// not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/au_dcoh.sv"
// The snoop, host-access and walk ports of the arbiter and host agent, and the
// flip and maintenance ports of the registers, are left open until the snoop
// engine, device-memory home, bias table and walker are built
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/au_dcoh.sv"
