+define+PBR_N_PORTS=2
+define+PBR_N_SESSIONS=2
+define+PBR_N_SYMBOLS=256
+define+PBR_N_ACCOUNTS=16
+define+PBR_N_ORDERS=1024
+define+PBR_N_PAIRS=2048
+define+PBR_PRICE_W=64
+define+PBR_QTY_W=32
+define+PBR_THROTTLE_EN=1
+define+PBR_PAIR_LIMIT_EN=1
+define+PBR_AUDIT_EN=1
+define+PBR_STP_LEVELS=2
+define+PBR_N_FIRMS=4
+define+PBR_N_TRADERS=64
-f rtl/pbr_files.f
