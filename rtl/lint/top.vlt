`verilator_config
// The memory masters, M2S and S2M channels and APB port belong to units that
// are not built yet, and the error events wait for the register block's log
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/au_dcoh.sv"
// The snoop, host-access and walk ports of the arbiter and host agent are left
// open until the snoop engine, device-memory home and walker are built
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/au_dcoh.sv"
