`verilator_config
// The APB port belongs to the register block, which is not built yet. The
// error events wait for its log, and the home's host operation, release and
// flip request outputs for the tag pipeline's host-access branch and the bias
// table.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/au_dcoh.sv"
// The snoop, host-access and walk ports of the arbiter and host agent are left
// open until the snoop engine, the tag pipeline's host-access branch and the
// walker are built
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/au_dcoh.sv"
