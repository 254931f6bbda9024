// mem unit sources, in dependency order
