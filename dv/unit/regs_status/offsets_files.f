-f dv/top/top_files.f
dv/unit/regs_status/report_offsets.sv
