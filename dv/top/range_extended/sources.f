-F ../../tb/top.f
