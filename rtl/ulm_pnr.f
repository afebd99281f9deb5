+define+ULM_NUM_SLOTS=256
-f rtl/ulm.f
