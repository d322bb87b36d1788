+define+PBR_N_PORTS=16
+define+PBR_N_SESSIONS=8
+define+PBR_N_SYMBOLS=65536
+define+PBR_N_ACCOUNTS=4096
+define+PBR_N_ORDERS=65536
+define+PBR_N_PAIRS=131072
+define+PBR_PRICE_W=64
+define+PBR_QTY_W=32
+define+PBR_THROTTLE_EN=1
+define+PBR_PAIR_LIMIT_EN=1
+define+PBR_AUDIT_EN=1
+define+PBR_STP_LEVELS=8
+define+PBR_N_FIRMS=64
+define+PBR_N_TRADERS=4096
-f rtl/pbr_files.f
