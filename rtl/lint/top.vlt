`verilator_config
// The memory masters and the M2S and S2M channels belong to units that are
// not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/au_dcoh.sv"
// The snoop, host-access and walk ports of the arbiter and host agent, and the
// pipeline, home, walk-step and recall ports of the bias table and walker, are
// left open until the snoop engine, the device-memory home and the pipeline
// side of the flip engine and walker are connected
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/au_dcoh.sv"
