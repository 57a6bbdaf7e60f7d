-F odr.f
-GNUM_PORTS=8
-GWCB_LINES=32
