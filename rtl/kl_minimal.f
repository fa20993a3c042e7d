-f rtl/kl.f
-GPILEUP_EN=0
-GWEATHER_EN=0
-GSNAPSHOT_EN=0
