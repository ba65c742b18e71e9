-F cph.f
-GEnableL2c=0
-GEnableL5=0
