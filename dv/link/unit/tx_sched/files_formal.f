+define+TB_FORMAL
-F files.f
