+define+HY_SMALL
-f rtl/hy_files.f
