# Port black box for the large build

# Point every port instance at one module named odr_port and empty it. The ports take the
# same parameters, so that one black box stands for all eight, and the port is mapped and
# timed on its own in the large_port build.
set ports [tee -q -s result.string select -list-mod {odr_port$odr_top.g_port*}]
yosys rename [lindex $ports 0] odr_port
foreach module $ports {
  puts "share_port: $module becomes the odr_port black box"
  chtype -map $module odr_port odr_top
}
blackbox odr_port
hierarchy -check -top odr_top
