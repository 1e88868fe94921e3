`verilator_config
// The home's host operation, release and flip outputs, the pipeline and recall
// ports of the bias table, and the arbiter's host-access port are left open
// until the tag pipeline's host-access branch and the pipeline side of the
// flip engine are built
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/au_dcoh.sv"
// The host-access ports of the arbiter and the pipeline, home and recall ports
// of the bias table are left open for the same reason
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/au_dcoh.sv"
