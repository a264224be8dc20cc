+incdir+rtl/include
rtl/regs/apl_regs_log.v
rtl/regs/apl_regs_cnt.v
rtl/regs/apl_regs_report.v
rtl/regs/apl_regs.v
