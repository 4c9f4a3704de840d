-GLQ_DEPTH=16
-GSQ_DEPTH=12
-GMSHR_COUNT=4
-GNUM_WAYS=4
