-F odr.f
-GNUM_PORTS=2
-GWCB_LINES=8
