+define+TB_SMALL
-F files.f
