// fabric unit sources, in dependency order
