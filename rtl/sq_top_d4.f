-GD=4
-f rtl/sq_top.f
