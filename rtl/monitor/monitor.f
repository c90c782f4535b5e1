rtl/monitor/sey_monitor.sv
