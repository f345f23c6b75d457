+define+HF_CFG_FORMAL
-F ../rtl/hf.f
