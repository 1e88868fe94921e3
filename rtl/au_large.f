-f rtl/au_common.f
-f rtl/au_units.f
rtl/top/au_dcoh.sv
