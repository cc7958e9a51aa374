# Nearly all of this unit's 4,900 registers load straight from ports, so the
# hold repair may add as many buffers as there are cells.
repair_timing -hold -hold_margin 0 -max_buffer_percent 100
