# Port clock alignment in laypnr

# Give the virtual port clock the register clock arrival as source latency, and keep it so in every
# later step, report and written SDC
align_virtual_clocks -follow
