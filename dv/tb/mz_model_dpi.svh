`ifndef MZ_MODEL_DPI_SVH
`define MZ_MODEL_DPI_SVH

// BINDING API
import "DPI-C" function void mzm_reset(input int unsigned boot_pc);
import "DPI-C" function void mzm_write8(input int unsigned addr, input byte unsigned data);
import "DPI-C" function byte unsigned mzm_read8(input int unsigned addr);
import "DPI-C" function void mzm_set_region_state(input int region, input int state);
import "DPI-C" function int mzm_step();
import "DPI-C" function int unsigned mzm_last(input int field, input int index);
import "DPI-C" function int unsigned mzm_get_reg(input int r);
import "DPI-C" function int unsigned mzm_get_imm(input int k);
import "DPI-C" function int unsigned mzm_get_cr(input int cr);
import "DPI-C" function int unsigned mzm_get_pc();
import "DPI-C" function void mzm_irq(input int source);

// EXTRA CONTROLS
import "DPI-C" function void mzm_clear_memory();
import "DPI-C" function void mzm_set_itcm_ways(input int ways);
import "DPI-C" function void mzm_set_irq_level(input int source, input int level);
import "DPI-C" function int mzm_waiting();
import "DPI-C" function int mzm_irq_depth();

// CACHE AND DMA CONTROLS
import "DPI-C" function int unsigned mzm_loose_bits(input int r);
import "DPI-C" function void mzm_set_reg(input int r, input int unsigned value);
import "DPI-C" function void mzm_bus_error(input int kind, input int unsigned addr);
import "DPI-C" function void mzm_sync_word(input int unsigned addr);
import "DPI-C" function void mzm_sync_note();
import "DPI-C" function int mzm_open_byte(input int unsigned addr, input byte unsigned alt);
import "DPI-C" function int mzm_open_alt(input int unsigned addr);
import "DPI-C" function int mzm_choice_count(input int r);
import "DPI-C" function int unsigned mzm_choice_value(input int r, input int k, input int half);
import "DPI-C" function int unsigned mzm_choice_status(input int r);
import "DPI-C" function void mzm_take_load(input int r, input int unsigned lo, input int unsigned hi);

// STATUS REGISTERS
import "DPI-C" function void mzm_dcache_error(input int writeback, input int unsigned line);
import "DPI-C" function void mzm_dma_state(input int n, input int started, input int phase, input int unsigned ends,
                                           input int unsigned frame, input int unsigned bytes,
                                           input int unsigned bytes_limit, input int unsigned count,
                                           input int unsigned desc);
import "DPI-C" function void mzm_dma_short(input int n, input int unsigned bytes, input int unsigned desc, input int irq);

// INTERRUPT CONTROLLER
import "DPI-C" function void mzm_set_irq_lines(input int unsigned lines);
import "DPI-C" function void mzm_set_irq_recent(input int unsigned lines);
import "DPI-C" function int unsigned mzm_irq_pending(input int half);
import "DPI-C" function int mzm_irq_legal(input int source);
import "DPI-C" function int mzm_irq_best();
import "DPI-C" function void mzm_irq_settle();
import "DPI-C" function int mzm_irq_unsettled();
import "DPI-C" function void mzm_core_reset();

// EDGE SOURCES
import "DPI-C" function void mzm_irq_edges(input int unsigned inputs);
import "DPI-C" function void mzm_irq_edges_unsure(input int unsigned bits);
import "DPI-C" function int unsigned mzm_irq_unsure();

// MPU AND DEBUG
import "DPI-C" function void mzm_mpu_switch(input int set);
import "DPI-C" function int mzm_mpu_active();
import "DPI-C" function void mzm_dbg_set_bkpt(input int enable);
import "DPI-C" function void mzm_dbg_set_watch(input int w, input int unsigned addr, input int unsigned mask,
                                               input int unsigned ctrl);
import "DPI-C" function int mzm_dbg_events();
import "DPI-C" function void mzm_dbg_write(input int kind, input int index, input int unsigned value);
import "DPI-C" function void mzm_dbg_reset();
import "DPI-C" function void mzm_dbg_halt();

`endif
