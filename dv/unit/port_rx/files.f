-f dv/unit/port_env/files.f
