# Port sharing for the large build

# Point every port instance at the first port's module, so that the port is mapped
# once. The ports take the same parameters, so their modules are identical.
set first_port {odr_port$odr_top.g_port[0].u_port}
foreach module [tee -q -s result.string select -list-mod {odr_port$odr_top.g_port*}] {
  if {$module ne $first_port} {
    puts "share_port: $module becomes $first_port"
    chtype -map $module $first_port odr_top
  }
}
hierarchy -check -top odr_top
