# Units of both builds, each laid out alone at the layout sizes (32 KiB SLC,
# 1,024 filter entries in hn). A unit is one module with the parameters its
# build gives it. Units that are the same module with the same parameters in
# both builds are laid out once.
#
# UNIT_<name> holds the module, the file list and the parameters, and
# DIE_<name> the die's width and height in um. Units without a DIE_ entry
# take a square die from CORE_UTILIZATION. MACROS_<name> names the macro rows
# of pnr/macros.tcl for units with SRAMs.

PNR_UNITS := rst_sync region slc_data mem_port \
             hn_regs hn_io_port hn_tdma hn_tracker hn_entry hn_lookup hn_maint hn_cluster_port hn_snoop \
             pool_regs pool_io_port pool_tdma pool_tracker pool_entry pool_lookup pool_maint

# Same in both builds
UNIT_rst_sync := slh_rst_sync rtl/hn.f
UNIT_region   := slh_region rtl/hn.f
UNIT_slc_data := slh_slc_data rtl/hn.f SlcKib=32 VictimDepth=4
UNIT_mem_port := slh_mem_port rtl/hn.f WriteDepth=64 VictimDepth=4

# hn
UNIT_hn_regs         := slh_regs rtl/hn.f SlcKib=32 FilterEntries=1024
UNIT_hn_io_port      := slh_io_port rtl/hn.f
UNIT_hn_tdma         := slh_tdma rtl/hn.f
UNIT_hn_tracker      := slh_tracker rtl/hn.f SlcKib=32 FilterEntries=1024
UNIT_hn_entry        := slh_tracker_entry rtl/hn.f
UNIT_hn_lookup       := slh_lookup rtl/hn.f SlcKib=32 FilterEntries=1024
UNIT_hn_maint        := slh_maint rtl/hn.f SlcKib=32
UNIT_hn_cluster_port := slh_cluster_port rtl/hn.f
UNIT_hn_snoop        := slh_snoop rtl/hn.f

# pool (Build 1), whose core keeps the default 4,096 filter entries
UNIT_pool_regs     := slh_regs rtl/pool.f Build=1 SlcKib=32
UNIT_pool_io_port  := slh_io_port rtl/pool.f Build=1 Requester=0
UNIT_pool_tdma     := slh_tdma rtl/pool.f Build=1
UNIT_pool_tracker  := slh_tracker rtl/pool.f Build=1 SlcKib=32
UNIT_pool_entry    := slh_tracker_entry rtl/pool.f Build=1
UNIT_pool_lookup   := slh_lookup rtl/pool.f Build=1 SlcKib=32
UNIT_pool_maint    := slh_maint rtl/pool.f Build=1 SlcKib=32

# Dies of the units with macros or many ports
DIE_slc_data   := 3400 1700
DIE_mem_port   := 3200 2700
DIE_hn_lookup  := 3200 1800
DIE_pool_lookup := 3200 900
DIE_hn_tracker := 5000 5000
DIE_pool_tracker := 5000 5000
DIE_hn_entry   := 1000 1000
DIE_pool_entry := 1000 1000
DIE_region     := 700 700
DIE_hn_tdma    := 520 520
DIE_pool_tdma  := 520 520
DIE_hn_maint   := 560 560
DIE_pool_maint := 560 560
DIE_hn_regs    := 700 700
DIE_pool_regs  := 700 700
DIE_rst_sync   := 120 120

# Macro rows: macros per row, the band on the pin side of each row in um, and
# where the bands between rows serve as routing channels, the percentage of
# them that cells may fill
MACROS_slc_data    := 3 100
MACROS_mem_port    := 3 60
MACROS_hn_lookup   := 3 80 0
MACROS_pool_lookup := 3 80

# Heights in um between which a unit with macros keeps its ports
PINS_mem_port := 880 1820

# Placement density where the default crowds the routing
DENSITY_hn_lookup := 0.50
DENSITY_mem_port  := 0.50
DENSITY_hn_tracker := 0.30
DENSITY_pool_tracker := 0.30
