// bank unit sources, in dependency order
