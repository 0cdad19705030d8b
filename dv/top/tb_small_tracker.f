+define+CK_TB_SMALL_TRACKER
-f dv/top/tb.f
