# =============================================================================
# constraints.sdc : clock and I/O constraints for rz_top
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# ASAP7 library times are in picoseconds, so 2350 ps is 425 MHz.
set clk_period 2350

create_clock -name core_clock -period $clk_period [get_ports clk_i]

# -----------------------------------------------------------------------------
# I/O budget
# -----------------------------------------------------------------------------
# Every port is registered on the far side by a block on the same clock. The
# maximum delay of 30 % (705 ps) is that block's share of the period (its
# clock-to-Q or setup, and wiring), which leaves 70 % inside rz_top. The
# minimum delay of 5 % (117.5 ps) is the shortest outside path (clock-to-Q on
# inputs, path beyond the far flop's hold time on outputs), and hold is checked
# against it.
set io_max_delay [expr {0.30 * $clk_period}]
set io_min_delay [expr {0.05 * $clk_period}]

# rst_ni is a synchronous reset and is timed as the data input it is, with the
# same budget as the other inputs. Before placement its net is unbuffered, so
# the synthesis timing report adds an estimate of the buffered net to its
# input delay, judges its paths on lines of their own and leaves them out of
# the path tables. From placement on, the net is buffered and its paths are
# judged like any other.
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock core_clock -max $io_max_delay $data_inputs
set_input_delay -clock core_clock -min $io_min_delay $data_inputs

set_output_delay -clock core_clock -max $io_max_delay [all_outputs]
set_output_delay -clock core_clock -min $io_min_delay [all_outputs]
