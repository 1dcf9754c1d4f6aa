+define+CPS_XBAR_CREDITS
-f dv/unit/xbar/files.f
