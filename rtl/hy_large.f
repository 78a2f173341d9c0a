-f rtl/hy_files.f
