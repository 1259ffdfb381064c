+incdir+rtl/include
rtl/ag_interp_table.v
rtl/ag_interp_nco.v
rtl/ag_interp_lane.v
rtl/ag_interp_regroup.v
rtl/ag_interp.v
