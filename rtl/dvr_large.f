-GNUM_CHAINS=4
-GNUM_STREAMS=4
-F dvr_files.f
