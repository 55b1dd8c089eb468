-f rtl/mar.f
rtl/mar_top_small.sv
