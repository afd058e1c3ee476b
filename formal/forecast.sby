[tasks]
conserve
place
read

[options]
mode bmc
depth 8
timeout 2400

[engines]
smtbmc bitwuzla

[script]
plugin -i slang
conserve: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_CONSERVE --top cq_forecast_prop cq_pkg.sv cq_ram_1rw.sv cq_fifo.sv cq_init_sweep.sv cq_fc_calendar.sv cq_fc_intake.sv cq_forecast.sv cq_forecast_prop.sv
place: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_PLACE --top cq_forecast_prop cq_pkg.sv cq_ram_1rw.sv cq_fifo.sv cq_init_sweep.sv cq_fc_calendar.sv cq_fc_intake.sv cq_forecast.sv cq_forecast_prop.sv
read: read_slang -D SYNTHESIS -D FORMAL -D FORMAL_READ --top cq_forecast_prop cq_pkg.sv cq_ram_1rw.sv cq_fifo.sv cq_init_sweep.sv cq_fc_calendar.sv cq_fc_intake.sv cq_forecast.sv cq_forecast_prop.sv
prep -top cq_forecast_prop

[files]
../rtl/cq_pkg.sv
../rtl/cq_ram_1rw.sv
../rtl/cq_fifo.sv
../rtl/cq_init_sweep.sv
../rtl/cq_fc_calendar.sv
../rtl/cq_fc_intake.sv
../rtl/cq_forecast.sv
cq_forecast_prop.sv
