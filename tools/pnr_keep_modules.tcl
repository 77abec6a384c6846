# kept modules leave layout with the ports of synthesis, and an instance of a module shares its
# build with the others, so that each module can be proved against its RTL alone
set_opt_config -keep_module_ports 1 -share_modules 1
