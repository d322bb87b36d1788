+define+PBR_N_PORTS=1
+define+PBR_N_SESSIONS=1
+define+PBR_N_SYMBOLS=256
+define+PBR_N_ACCOUNTS=16
+define+PBR_N_ORDERS=1024
+define+PBR_N_PAIRS=2048
+define+PBR_PRICE_W=32
+define+PBR_QTY_W=24
+define+PBR_THROTTLE_EN=0
+define+PBR_PAIR_LIMIT_EN=0
+define+PBR_AUDIT_EN=0
+define+PBR_STP_LEVELS=0
+define+PBR_N_FIRMS=3
+define+PBR_N_TRADERS=24
-f rtl/pbr_files.f
