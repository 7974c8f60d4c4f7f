+define+HFS_BUILD_LARGE
rtl/hfs_pkg.sv
