-GNUM_CHAINS=2
-GNUM_STREAMS=2
-F dvr_files.f
