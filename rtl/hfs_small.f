rtl/hfs_pkg.sv
