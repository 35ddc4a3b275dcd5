+define+TB_SMALL
-f dv/chan_buf/tb.f
