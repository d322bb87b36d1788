+define+PBR_N_PORTS=8
+define+PBR_N_SESSIONS=4
+define+PBR_N_SYMBOLS=16384
+define+PBR_N_ACCOUNTS=1024
+define+PBR_N_ORDERS=16384
+define+PBR_N_PAIRS=32768
+define+PBR_PRICE_W=64
+define+PBR_QTY_W=32
+define+PBR_THROTTLE_EN=1
+define+PBR_PAIR_LIMIT_EN=1
+define+PBR_AUDIT_EN=1
+define+PBR_STP_LEVELS=4
+define+PBR_N_FIRMS=16
+define+PBR_N_TRADERS=1024
-f rtl/pbr_files.f
