# M22: the default of walk_req_o is all ones instead of all zeros. Every field
# of walk_req_t is assigned right after the default, so no output can differ.

[gold]
read_slang -D SYNTHESIS -I rtl/include rtl/pkg/au_pkg.sv rtl/pkg/au_cxl_pkg.sv rtl/common/au_prio_enc.sv rtl/bias/au_bias_flip.sv --top au_bias_flip
prep -top au_bias_flip
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I mutant/rtl/include mutant/rtl/pkg/au_pkg.sv mutant/rtl/pkg/au_cxl_pkg.sv mutant/rtl/common/au_prio_enc.sv mutant/rtl/bias/au_bias_flip.sv --top au_bias_flip
prep -top au_bias_flip
memory_map
opt_clean

[strategy sat]
use sat
depth 5
