rtl/jd_pkg.sv
dv/unit/ctx_budget/tb_ctx_budget.sv
